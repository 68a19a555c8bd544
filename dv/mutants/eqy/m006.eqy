# Mutant m006 against the unmutated design
# The whole block is read with every unit but ol_ctl as a black box, so that the clock enable
# outputs of ol_ctl are compared where they are used.

[gold]
read_slang --ignore-assertions -f gold.f --top ol_bpu --keep-hierarchy
blackbox ol_clock_gate* ol_pred$* ol_ubtb$* ol_btb$* ol_tage$* ol_sc_loop$* ol_ittage$* ol_ras$* ol_hist$* ol_ftq$* ol_backend_reg$* ol_predec$* ol_lpbuf$* ol_update$* ol_ctl_counters$*
hierarchy -top ol_bpu
flatten

[gate]
read_slang --ignore-assertions -f gate.f --top ol_bpu --keep-hierarchy
blackbox ol_clock_gate* ol_pred$* ol_ubtb$* ol_btb$* ol_tage$* ol_sc_loop$* ol_ittage$* ol_ras$* ol_hist$* ol_ftq$* ol_backend_reg$* ol_predec$* ol_lpbuf$* ol_update$* ol_ctl_counters$*
hierarchy -top ol_bpu
flatten

[match *]
gold-nomatch *clk_en*

[strategy sat]
use sat
depth 5
