# Counted loop of 33 32-bit instructions (66 parcels, 5 blocks) in a called function

#define LENGTH 33

#include "lpbody.inc"
