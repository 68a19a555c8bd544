# Micro-BTB S3 invalidation under the inclusion rules
# prove shows by induction that UbtbS3Inval_C cannot be hit, and reach shows that the environment
# still lets a block fill, rewrite and miss with the key, also right after a CTRL change. The
# pseudo-LRU state is left free, so any entry can be the victim.

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 8
timeout 900

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D UBTB_PROVE ol_pkg.sv ol_clock_gate.sv ol_ubtb.sv ubtb_s3_inval.sv --top ubtb_s3_inval
reach: read_slang -D SYNTHESIS ol_pkg.sv ol_clock_gate.sv ol_ubtb.sv ubtb_s3_inval.sv --top ubtb_s3_inval
prep -flatten -top ubtb_s3_inval
cutpoint w:dut.plru_q

[files]
../../rtl/ol_pkg.sv
../formal/ol_clock_gate.sv
../../rtl/ol_ubtb.sv
ubtb_s3_inval.sv
