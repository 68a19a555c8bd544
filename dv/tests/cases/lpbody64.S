# Counted loop of 64 32-bit instructions (128 parcels, 8 blocks) in a called function

#define LENGTH 64

#include "lpbody.inc"
