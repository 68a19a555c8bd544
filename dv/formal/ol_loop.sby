# Loop predictor record slot proof

[tasks]
slot_free
slot_free_cover

[options]
slot_free: mode prove
slot_free: depth 1
slot_free_cover: mode cover
slot_free_cover: depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS ol_pkg.sv ol_loop.sv ol_loop_rules.sv ol_loop_formal.sv --top ol_loop_formal
prep -flatten -top ol_loop_formal
memory_map
opt -fast
opt_clean

[files]
../../rtl/ol_pkg.sv
../../rtl/ol_loop.sv
ol_loop_rules.sv
ol_loop_formal.sv
