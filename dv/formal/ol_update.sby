# Update queue proofs

[tasks]
rules
queue
btb
bim
sc
tage
itt

[options]
mode prove
rules: depth 1
queue: depth 4
btb: depth 4
bim: depth 4
sc: depth 4
tage: depth 4
itt: depth 4
timeout 300

[engines]
rules: smtbmc yices
queue: smtbmc yices
btb: smtbmc yices
bim: smtbmc yices
sc: smtbmc yices
tage: smtbmc yices
itt: smtbmc yices

[script]
rules: read_slang -D FORMAL -D OL_FORMAL_RULES ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_update_checker.sv ol_update_bind.sv ol_update_port_link.sv ol_update_formal.sv --top ol_update_formal
queue: read_slang -D FORMAL -D OL_FORMAL_QUEUE ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_update_checker.sv ol_update_bind.sv ol_update_port_link.sv ol_update_formal.sv --top ol_update_formal
btb: read_slang -D FORMAL -D OL_FORMAL_SHALLOW -D OL_FORMAL_LEMMAS -D OL_FORMAL_ARRAYS=12'h001 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_update_checker.sv ol_update_bind.sv ol_update_port_link.sv ol_update_formal.sv --top ol_update_formal
bim: read_slang -D FORMAL -D OL_FORMAL_SHALLOW -D OL_FORMAL_LEMMAS -D OL_FORMAL_ARRAYS=12'h002 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_update_checker.sv ol_update_bind.sv ol_update_port_link.sv ol_update_formal.sv --top ol_update_formal
sc: read_slang -D FORMAL -D OL_FORMAL_SHALLOW -D OL_FORMAL_LEMMAS -D OL_FORMAL_ARRAYS=12'h004 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_update_checker.sv ol_update_bind.sv ol_update_port_link.sv ol_update_formal.sv --top ol_update_formal
tage: read_slang -D FORMAL -D OL_FORMAL_SHALLOW -D OL_FORMAL_LEMMAS -D OL_FORMAL_ARRAYS=12'h1f8 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_update_checker.sv ol_update_bind.sv ol_update_port_link.sv ol_update_formal.sv --top ol_update_formal
itt: read_slang -D FORMAL -D OL_FORMAL_SHALLOW -D OL_FORMAL_LEMMAS -D OL_FORMAL_ARRAYS=12'he00 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_update_checker.sv ol_update_bind.sv ol_update_port_link.sv ol_update_formal.sv --top ol_update_formal
prep -flatten -top ol_update_formal

# Leave every silent decision free, which covers both outcomes of each merge
cutpoint w:dut.u_bim.u_port.silent w:dut.u_sc.u_port.silent w:dut.u_tage.g_table*.u_port.silent w:dut.u_itt.g_table*.u_port.silent

# Leave the outputs of the other engines free in the proof of one engine
btb: cutpoint w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.done_o w:dut.u_tage.done_idx_o w:dut.u_tage.silent_o w:dut.u_tage.hold_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
bim: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.done_o w:dut.u_tage.done_idx_o w:dut.u_tage.silent_o w:dut.u_tage.hold_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
sc: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.done_o w:dut.u_tage.done_idx_o w:dut.u_tage.silent_o w:dut.u_tage.hold_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
tage: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
itt: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.done_o w:dut.u_tage.done_idx_o w:dut.u_tage.silent_o w:dut.u_tage.hold_o
queue: cutpoint w:dut.u_bim.done_idx_o w:dut.u_bim.done_o w:dut.u_bim.empty_o w:dut.u_bim.hold_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.silent_o w:dut.u_btb.done_idx_o w:dut.u_btb.done_o w:dut.u_btb.empty_o w:dut.u_btb.hold_o w:dut.u_btb.region_ctx_o w:dut.u_btb.region_upper_o w:dut.u_btb.req_o w:dut.u_itt.done_idx_o w:dut.u_itt.done_o w:dut.u_itt.empty_o w:dut.u_itt.hold_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.silent_o w:dut.u_sc.done_idx_o w:dut.u_sc.done_o w:dut.u_sc.empty_o w:dut.u_sc.hold_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.silent_o w:dut.u_tage.done_idx_o w:dut.u_tage.done_o w:dut.u_tage.hold_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.silent_o
opt_clean

[files]
../../rtl/ol_pkg.sv
../../rtl/ol_regfile.sv
../../rtl/ol_update_port.sv
../../rtl/ol_update_btb.sv
../../rtl/ol_update_bim.sv
../../rtl/ol_update_tage.sv
../../rtl/ol_update_sc.sv
../../rtl/ol_update_itt.sv
../../rtl/ol_update.sv
ol_update_checker.sv
ol_update_bind.sv
ol_update_port_link.sv
ol_update_formal.sv
