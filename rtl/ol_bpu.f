rtl/ol_pkg.sv
rtl/ol_sram_sp.sv
rtl/ol_regfile.sv
rtl/ol_clock_gate.sv
rtl/ol_ubtb.sv
rtl/ol_btb_region.sv
rtl/ol_btb.sv
rtl/ol_tage_table.sv
rtl/ol_tage.sv
rtl/ol_loop.sv
rtl/ol_sc.sv
rtl/ol_sc_loop.sv
rtl/ol_ittage.sv
rtl/ol_ras.sv
rtl/ol_hist.sv
rtl/ol_pred_s2.sv
rtl/ol_pred_s4.sv
rtl/ol_pred_lpbuf.sv
rtl/ol_pred.sv
rtl/ol_backend_reg.sv
rtl/ol_ftq_fetch.sv
rtl/ol_ftq_redirect.sv
rtl/ol_ftq_outcome.sv
rtl/ol_ftq_commit.sv
rtl/ol_ftq.sv
rtl/ol_predec_insn.sv
rtl/ol_predec_scan.sv
rtl/ol_predec_lanes.sv
rtl/ol_predec.sv
rtl/ol_ibuf.sv
rtl/ol_lpbuf.sv
rtl/ol_update_port.sv
rtl/ol_update_btb.sv
rtl/ol_update_bim.sv
rtl/ol_update_tage.sv
rtl/ol_update_sc.sv
rtl/ol_update_itt.sv
rtl/ol_update.sv
rtl/ol_ctl_counters.sv
rtl/ol_ctl.sv
rtl/ol_bpu.sv
