# Mutant m020 against the unmutated return stack
# The mutant lets fill select the record at fill_end as well, which the S3 or flush write of the
# same cycle overwrites. Every register and named signal except fill is matched by name, and
# equiv_simple proves each matched point from the matched points of its own cone, so the proof
# covers only the cone of the changed compare. equiv_induct takes what is left. eqy split the
# same problem into about 3,500 partitions and had proved 128 of them after 8 minutes.

read_slang --ignore-assertions -f gold.f --top ol_ras
prep -flatten -top ol_ras
async2sync
opt_clean
rename ol_ras gold
design -stash gold

read_slang --ignore-assertions -f gate.f --top ol_ras
prep -flatten -top ol_ras
async2sync
opt_clean
cd ol_ras
rename fill fill_mutated
cd ..
rename ol_ras gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
