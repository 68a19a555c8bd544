# Instruction buffer proofs

[tasks]
ibuf

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc boolector

[script]
read_slang -D FORMAL -D SYNTHESIS ol_pkg.sv ol_lpbuf.sv ol_lpbuf_checker.sv ol_lpbuf_formal.sv --top ol_lpbuf_formal
prep -flatten -top ol_lpbuf_formal
memory_map
opt -fast
opt_clean

[files]
../../rtl/ol_pkg.sv
../../rtl/ol_lpbuf.sv
ol_lpbuf_checker.sv
ol_lpbuf_formal.sv
