# Counted loop of 63 32-bit instructions (126 parcels, 8 blocks) in a called function

#define LENGTH 63

#include "lpbody.inc"
