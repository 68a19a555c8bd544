# FTQ proofs

[tasks]
ftq
ftq_cover
ftq_need

[options]
ftq: mode prove
ftq: depth 2
ftq_cover: mode cover
ftq_cover: depth 7
ftq_need: mode bmc
ftq_need: depth 10
timeout 300

[engines]
ftq: smtbmc yices
ftq_cover: smtbmc bitwuzla
ftq_need: abc bmc3

[script]
~ftq_need: read_slang -D FORMAL -D SYNTHESIS ol_pkg.sv ol_regfile.sv ol_ftq_fetch.sv ol_ftq_redirect.sv ol_ftq_outcome.sv ol_ftq_commit.sv ol_ftq.sv ol_ftq_checker.sv ol_ftq_bind.sv ol_ftq_formal.sv --top ol_ftq_formal
ftq_need: read_slang -D FORMAL -D SYNTHESIS -D OL_FORMAL_NEED ol_pkg.sv ol_regfile.sv ol_ftq_fetch.sv ol_ftq_redirect.sv ol_ftq_outcome.sv ol_ftq_commit.sv ol_ftq.sv ol_ftq_checker.sv ol_ftq_bind.sv ol_ftq_formal.sv --top ol_ftq_formal
prep -flatten -top ol_ftq_formal
opt_clean

[files]
ol_pkg.sv ${OL_FORMAL_FTQ_PKG}
../../rtl/ol_regfile.sv
../../rtl/ol_ftq_fetch.sv
../../rtl/ol_ftq_redirect.sv
../../rtl/ol_ftq_outcome.sv
../../rtl/ol_ftq_commit.sv
../../rtl/ol_ftq.sv
ol_ftq_checker.sv
ol_ftq_bind.sv
ol_ftq_formal.sv
