# Mutant m044 against the unmutated instruction buffer
# The mutant widens the ring size constant in the wrap of ring_add to seven bits. The difference
# is truncated back to the six bits of sum, where both widths give the same value, so both copies
# compute the same next state from every state. Every register and named signal is matched by
# name, and equiv_simple proves each matched point from the matched points of its own cone.

read_slang --ignore-assertions -f gold.f --top ol_ibuf
prep -flatten -top ol_ibuf
async2sync
opt_clean
rename ol_ibuf gold
design -stash gold

read_slang --ignore-assertions -f gate.f --top ol_ibuf
prep -flatten -top ol_ibuf
async2sync
opt_clean
rename ol_ibuf gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
