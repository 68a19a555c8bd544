# Instruction buffer proofs

[tasks]
ibuf
ibuf_cover

[options]
ibuf: mode prove
ibuf: depth 1
ibuf_cover: mode cover
ibuf_cover: depth 6
# Allow 900 s, because the induction took 60 to 271 s on a loaded machine
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS ol_pkg.sv ol_ibuf.sv ol_ibuf_checker.sv ol_ibuf_formal.sv --top ol_ibuf_formal
prep -flatten -top ol_ibuf_formal
memory_map
opt
wreduce
opt_clean

[files]
ol_pkg.sv ${OL_FORMAL_FTQ_PKG}
../../rtl/ol_ibuf.sv
ol_ibuf_checker.sv
ol_ibuf_formal.sv
