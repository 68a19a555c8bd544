# Training progress proofs

[tasks]
progress_btb
progress_bim
progress_sc
progress_tage0
progress_tage1
progress_tage2
progress_tage3
progress_tage4
progress_tage5
progress_itt0
progress_itt1
progress_itt2

[options]
mode bmc
depth 28
timeout 300

[engines]
abc bmc3

[script]
progress_btb: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h001 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_bim: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h002 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_sc: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h004 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_tage0: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h008 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_tage1: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h010 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_tage2: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h020 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_tage3: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h040 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_tage4: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h080 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_tage5: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h100 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_itt0: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h200 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_itt1: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h400 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
progress_itt2: read_slang -D FORMAL -D OL_FORMAL_PROGRESS_ARRAYS=12'h800 ol_pkg.sv ol_regfile.sv ol_update_port.sv ol_update_btb.sv ol_update_bim.sv ol_update_tage.sv ol_update_sc.sv ol_update_itt.sv ol_update.sv ol_progress_checker.sv ol_progress_bind.sv ol_update_formal.sv --top ol_update_formal
prep -flatten -top ol_update_formal

# Leave the outputs of the other engines, and of the other tables of a table's engine, free
progress_btb: cutpoint w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.done_o w:dut.u_tage.done_idx_o w:dut.u_tage.silent_o w:dut.u_tage.hold_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
progress_bim: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.done_o w:dut.u_tage.done_idx_o w:dut.u_tage.silent_o w:dut.u_tage.hold_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
progress_sc: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.done_o w:dut.u_tage.done_idx_o w:dut.u_tage.silent_o w:dut.u_tage.hold_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
progress_tage0: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
progress_tage0: cutpoint w:dut.u_tage.g_table[[]1].u_port.idle_done_o w:dut.u_tage.g_table[[]1].u_port.head_work_o w:dut.u_tage.g_table[[]1].u_port.head_data_o w:dut.u_tage.g_table[[]1].u_port.head_idle_o w:dut.u_tage.g_table[[]1].u_port.req_valid_o w:dut.u_tage.g_table[[]1].u_port.req_write_o w:dut.u_tage.g_table[[]1].u_port.req_row_o w:dut.u_tage.g_table[[]1].u_port.done_o w:dut.u_tage.g_table[[]1].u_port.done_idx_o w:dut.u_tage.g_table[[]1].u_port.silent_o w:dut.u_tage.g_table[[]1].u_port.hold_o w:dut.u_tage.g_table[[]1].u_port.empty_o w:dut.u_tage.g_table[[]2].u_port.idle_done_o w:dut.u_tage.g_table[[]2].u_port.head_work_o w:dut.u_tage.g_table[[]2].u_port.head_data_o w:dut.u_tage.g_table[[]2].u_port.head_idle_o w:dut.u_tage.g_table[[]2].u_port.req_valid_o w:dut.u_tage.g_table[[]2].u_port.req_write_o w:dut.u_tage.g_table[[]2].u_port.req_row_o w:dut.u_tage.g_table[[]2].u_port.done_o w:dut.u_tage.g_table[[]2].u_port.done_idx_o w:dut.u_tage.g_table[[]2].u_port.silent_o w:dut.u_tage.g_table[[]2].u_port.hold_o w:dut.u_tage.g_table[[]2].u_port.empty_o w:dut.u_tage.g_table[[]3].u_port.idle_done_o w:dut.u_tage.g_table[[]3].u_port.head_work_o w:dut.u_tage.g_table[[]3].u_port.head_data_o w:dut.u_tage.g_table[[]3].u_port.head_idle_o w:dut.u_tage.g_table[[]3].u_port.req_valid_o w:dut.u_tage.g_table[[]3].u_port.req_write_o w:dut.u_tage.g_table[[]3].u_port.req_row_o w:dut.u_tage.g_table[[]3].u_port.done_o w:dut.u_tage.g_table[[]3].u_port.done_idx_o w:dut.u_tage.g_table[[]3].u_port.silent_o w:dut.u_tage.g_table[[]3].u_port.hold_o w:dut.u_tage.g_table[[]3].u_port.empty_o w:dut.u_tage.g_table[[]4].u_port.idle_done_o w:dut.u_tage.g_table[[]4].u_port.head_work_o w:dut.u_tage.g_table[[]4].u_port.head_data_o w:dut.u_tage.g_table[[]4].u_port.head_idle_o w:dut.u_tage.g_table[[]4].u_port.req_valid_o w:dut.u_tage.g_table[[]4].u_port.req_write_o w:dut.u_tage.g_table[[]4].u_port.req_row_o w:dut.u_tage.g_table[[]4].u_port.done_o w:dut.u_tage.g_table[[]4].u_port.done_idx_o w:dut.u_tage.g_table[[]4].u_port.silent_o w:dut.u_tage.g_table[[]4].u_port.hold_o w:dut.u_tage.g_table[[]4].u_port.empty_o w:dut.u_tage.g_table[[]5].u_port.idle_done_o w:dut.u_tage.g_table[[]5].u_port.head_work_o w:dut.u_tage.g_table[[]5].u_port.head_data_o w:dut.u_tage.g_table[[]5].u_port.head_idle_o w:dut.u_tage.g_table[[]5].u_port.req_valid_o w:dut.u_tage.g_table[[]5].u_port.req_write_o w:dut.u_tage.g_table[[]5].u_port.req_row_o w:dut.u_tage.g_table[[]5].u_port.done_o w:dut.u_tage.g_table[[]5].u_port.done_idx_o w:dut.u_tage.g_table[[]5].u_port.silent_o w:dut.u_tage.g_table[[]5].u_port.hold_o w:dut.u_tage.g_table[[]5].u_port.empty_o
progress_tage1: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
progress_tage1: cutpoint w:dut.u_tage.g_table[[]0].u_port.idle_done_o w:dut.u_tage.g_table[[]0].u_port.head_work_o w:dut.u_tage.g_table[[]0].u_port.head_data_o w:dut.u_tage.g_table[[]0].u_port.head_idle_o w:dut.u_tage.g_table[[]0].u_port.req_valid_o w:dut.u_tage.g_table[[]0].u_port.req_write_o w:dut.u_tage.g_table[[]0].u_port.req_row_o w:dut.u_tage.g_table[[]0].u_port.done_o w:dut.u_tage.g_table[[]0].u_port.done_idx_o w:dut.u_tage.g_table[[]0].u_port.silent_o w:dut.u_tage.g_table[[]0].u_port.hold_o w:dut.u_tage.g_table[[]0].u_port.empty_o w:dut.u_tage.g_table[[]2].u_port.idle_done_o w:dut.u_tage.g_table[[]2].u_port.head_work_o w:dut.u_tage.g_table[[]2].u_port.head_data_o w:dut.u_tage.g_table[[]2].u_port.head_idle_o w:dut.u_tage.g_table[[]2].u_port.req_valid_o w:dut.u_tage.g_table[[]2].u_port.req_write_o w:dut.u_tage.g_table[[]2].u_port.req_row_o w:dut.u_tage.g_table[[]2].u_port.done_o w:dut.u_tage.g_table[[]2].u_port.done_idx_o w:dut.u_tage.g_table[[]2].u_port.silent_o w:dut.u_tage.g_table[[]2].u_port.hold_o w:dut.u_tage.g_table[[]2].u_port.empty_o w:dut.u_tage.g_table[[]3].u_port.idle_done_o w:dut.u_tage.g_table[[]3].u_port.head_work_o w:dut.u_tage.g_table[[]3].u_port.head_data_o w:dut.u_tage.g_table[[]3].u_port.head_idle_o w:dut.u_tage.g_table[[]3].u_port.req_valid_o w:dut.u_tage.g_table[[]3].u_port.req_write_o w:dut.u_tage.g_table[[]3].u_port.req_row_o w:dut.u_tage.g_table[[]3].u_port.done_o w:dut.u_tage.g_table[[]3].u_port.done_idx_o w:dut.u_tage.g_table[[]3].u_port.silent_o w:dut.u_tage.g_table[[]3].u_port.hold_o w:dut.u_tage.g_table[[]3].u_port.empty_o w:dut.u_tage.g_table[[]4].u_port.idle_done_o w:dut.u_tage.g_table[[]4].u_port.head_work_o w:dut.u_tage.g_table[[]4].u_port.head_data_o w:dut.u_tage.g_table[[]4].u_port.head_idle_o w:dut.u_tage.g_table[[]4].u_port.req_valid_o w:dut.u_tage.g_table[[]4].u_port.req_write_o w:dut.u_tage.g_table[[]4].u_port.req_row_o w:dut.u_tage.g_table[[]4].u_port.done_o w:dut.u_tage.g_table[[]4].u_port.done_idx_o w:dut.u_tage.g_table[[]4].u_port.silent_o w:dut.u_tage.g_table[[]4].u_port.hold_o w:dut.u_tage.g_table[[]4].u_port.empty_o w:dut.u_tage.g_table[[]5].u_port.idle_done_o w:dut.u_tage.g_table[[]5].u_port.head_work_o w:dut.u_tage.g_table[[]5].u_port.head_data_o w:dut.u_tage.g_table[[]5].u_port.head_idle_o w:dut.u_tage.g_table[[]5].u_port.req_valid_o w:dut.u_tage.g_table[[]5].u_port.req_write_o w:dut.u_tage.g_table[[]5].u_port.req_row_o w:dut.u_tage.g_table[[]5].u_port.done_o w:dut.u_tage.g_table[[]5].u_port.done_idx_o w:dut.u_tage.g_table[[]5].u_port.silent_o w:dut.u_tage.g_table[[]5].u_port.hold_o w:dut.u_tage.g_table[[]5].u_port.empty_o
progress_tage2: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
progress_tage2: cutpoint w:dut.u_tage.g_table[[]0].u_port.idle_done_o w:dut.u_tage.g_table[[]0].u_port.head_work_o w:dut.u_tage.g_table[[]0].u_port.head_data_o w:dut.u_tage.g_table[[]0].u_port.head_idle_o w:dut.u_tage.g_table[[]0].u_port.req_valid_o w:dut.u_tage.g_table[[]0].u_port.req_write_o w:dut.u_tage.g_table[[]0].u_port.req_row_o w:dut.u_tage.g_table[[]0].u_port.done_o w:dut.u_tage.g_table[[]0].u_port.done_idx_o w:dut.u_tage.g_table[[]0].u_port.silent_o w:dut.u_tage.g_table[[]0].u_port.hold_o w:dut.u_tage.g_table[[]0].u_port.empty_o w:dut.u_tage.g_table[[]1].u_port.idle_done_o w:dut.u_tage.g_table[[]1].u_port.head_work_o w:dut.u_tage.g_table[[]1].u_port.head_data_o w:dut.u_tage.g_table[[]1].u_port.head_idle_o w:dut.u_tage.g_table[[]1].u_port.req_valid_o w:dut.u_tage.g_table[[]1].u_port.req_write_o w:dut.u_tage.g_table[[]1].u_port.req_row_o w:dut.u_tage.g_table[[]1].u_port.done_o w:dut.u_tage.g_table[[]1].u_port.done_idx_o w:dut.u_tage.g_table[[]1].u_port.silent_o w:dut.u_tage.g_table[[]1].u_port.hold_o w:dut.u_tage.g_table[[]1].u_port.empty_o w:dut.u_tage.g_table[[]3].u_port.idle_done_o w:dut.u_tage.g_table[[]3].u_port.head_work_o w:dut.u_tage.g_table[[]3].u_port.head_data_o w:dut.u_tage.g_table[[]3].u_port.head_idle_o w:dut.u_tage.g_table[[]3].u_port.req_valid_o w:dut.u_tage.g_table[[]3].u_port.req_write_o w:dut.u_tage.g_table[[]3].u_port.req_row_o w:dut.u_tage.g_table[[]3].u_port.done_o w:dut.u_tage.g_table[[]3].u_port.done_idx_o w:dut.u_tage.g_table[[]3].u_port.silent_o w:dut.u_tage.g_table[[]3].u_port.hold_o w:dut.u_tage.g_table[[]3].u_port.empty_o w:dut.u_tage.g_table[[]4].u_port.idle_done_o w:dut.u_tage.g_table[[]4].u_port.head_work_o w:dut.u_tage.g_table[[]4].u_port.head_data_o w:dut.u_tage.g_table[[]4].u_port.head_idle_o w:dut.u_tage.g_table[[]4].u_port.req_valid_o w:dut.u_tage.g_table[[]4].u_port.req_write_o w:dut.u_tage.g_table[[]4].u_port.req_row_o w:dut.u_tage.g_table[[]4].u_port.done_o w:dut.u_tage.g_table[[]4].u_port.done_idx_o w:dut.u_tage.g_table[[]4].u_port.silent_o w:dut.u_tage.g_table[[]4].u_port.hold_o w:dut.u_tage.g_table[[]4].u_port.empty_o w:dut.u_tage.g_table[[]5].u_port.idle_done_o w:dut.u_tage.g_table[[]5].u_port.head_work_o w:dut.u_tage.g_table[[]5].u_port.head_data_o w:dut.u_tage.g_table[[]5].u_port.head_idle_o w:dut.u_tage.g_table[[]5].u_port.req_valid_o w:dut.u_tage.g_table[[]5].u_port.req_write_o w:dut.u_tage.g_table[[]5].u_port.req_row_o w:dut.u_tage.g_table[[]5].u_port.done_o w:dut.u_tage.g_table[[]5].u_port.done_idx_o w:dut.u_tage.g_table[[]5].u_port.silent_o w:dut.u_tage.g_table[[]5].u_port.hold_o w:dut.u_tage.g_table[[]5].u_port.empty_o
progress_tage3: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
progress_tage3: cutpoint w:dut.u_tage.g_table[[]0].u_port.idle_done_o w:dut.u_tage.g_table[[]0].u_port.head_work_o w:dut.u_tage.g_table[[]0].u_port.head_data_o w:dut.u_tage.g_table[[]0].u_port.head_idle_o w:dut.u_tage.g_table[[]0].u_port.req_valid_o w:dut.u_tage.g_table[[]0].u_port.req_write_o w:dut.u_tage.g_table[[]0].u_port.req_row_o w:dut.u_tage.g_table[[]0].u_port.done_o w:dut.u_tage.g_table[[]0].u_port.done_idx_o w:dut.u_tage.g_table[[]0].u_port.silent_o w:dut.u_tage.g_table[[]0].u_port.hold_o w:dut.u_tage.g_table[[]0].u_port.empty_o w:dut.u_tage.g_table[[]1].u_port.idle_done_o w:dut.u_tage.g_table[[]1].u_port.head_work_o w:dut.u_tage.g_table[[]1].u_port.head_data_o w:dut.u_tage.g_table[[]1].u_port.head_idle_o w:dut.u_tage.g_table[[]1].u_port.req_valid_o w:dut.u_tage.g_table[[]1].u_port.req_write_o w:dut.u_tage.g_table[[]1].u_port.req_row_o w:dut.u_tage.g_table[[]1].u_port.done_o w:dut.u_tage.g_table[[]1].u_port.done_idx_o w:dut.u_tage.g_table[[]1].u_port.silent_o w:dut.u_tage.g_table[[]1].u_port.hold_o w:dut.u_tage.g_table[[]1].u_port.empty_o w:dut.u_tage.g_table[[]2].u_port.idle_done_o w:dut.u_tage.g_table[[]2].u_port.head_work_o w:dut.u_tage.g_table[[]2].u_port.head_data_o w:dut.u_tage.g_table[[]2].u_port.head_idle_o w:dut.u_tage.g_table[[]2].u_port.req_valid_o w:dut.u_tage.g_table[[]2].u_port.req_write_o w:dut.u_tage.g_table[[]2].u_port.req_row_o w:dut.u_tage.g_table[[]2].u_port.done_o w:dut.u_tage.g_table[[]2].u_port.done_idx_o w:dut.u_tage.g_table[[]2].u_port.silent_o w:dut.u_tage.g_table[[]2].u_port.hold_o w:dut.u_tage.g_table[[]2].u_port.empty_o w:dut.u_tage.g_table[[]4].u_port.idle_done_o w:dut.u_tage.g_table[[]4].u_port.head_work_o w:dut.u_tage.g_table[[]4].u_port.head_data_o w:dut.u_tage.g_table[[]4].u_port.head_idle_o w:dut.u_tage.g_table[[]4].u_port.req_valid_o w:dut.u_tage.g_table[[]4].u_port.req_write_o w:dut.u_tage.g_table[[]4].u_port.req_row_o w:dut.u_tage.g_table[[]4].u_port.done_o w:dut.u_tage.g_table[[]4].u_port.done_idx_o w:dut.u_tage.g_table[[]4].u_port.silent_o w:dut.u_tage.g_table[[]4].u_port.hold_o w:dut.u_tage.g_table[[]4].u_port.empty_o w:dut.u_tage.g_table[[]5].u_port.idle_done_o w:dut.u_tage.g_table[[]5].u_port.head_work_o w:dut.u_tage.g_table[[]5].u_port.head_data_o w:dut.u_tage.g_table[[]5].u_port.head_idle_o w:dut.u_tage.g_table[[]5].u_port.req_valid_o w:dut.u_tage.g_table[[]5].u_port.req_write_o w:dut.u_tage.g_table[[]5].u_port.req_row_o w:dut.u_tage.g_table[[]5].u_port.done_o w:dut.u_tage.g_table[[]5].u_port.done_idx_o w:dut.u_tage.g_table[[]5].u_port.silent_o w:dut.u_tage.g_table[[]5].u_port.hold_o w:dut.u_tage.g_table[[]5].u_port.empty_o
progress_tage4: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
progress_tage4: cutpoint w:dut.u_tage.g_table[[]0].u_port.idle_done_o w:dut.u_tage.g_table[[]0].u_port.head_work_o w:dut.u_tage.g_table[[]0].u_port.head_data_o w:dut.u_tage.g_table[[]0].u_port.head_idle_o w:dut.u_tage.g_table[[]0].u_port.req_valid_o w:dut.u_tage.g_table[[]0].u_port.req_write_o w:dut.u_tage.g_table[[]0].u_port.req_row_o w:dut.u_tage.g_table[[]0].u_port.done_o w:dut.u_tage.g_table[[]0].u_port.done_idx_o w:dut.u_tage.g_table[[]0].u_port.silent_o w:dut.u_tage.g_table[[]0].u_port.hold_o w:dut.u_tage.g_table[[]0].u_port.empty_o w:dut.u_tage.g_table[[]1].u_port.idle_done_o w:dut.u_tage.g_table[[]1].u_port.head_work_o w:dut.u_tage.g_table[[]1].u_port.head_data_o w:dut.u_tage.g_table[[]1].u_port.head_idle_o w:dut.u_tage.g_table[[]1].u_port.req_valid_o w:dut.u_tage.g_table[[]1].u_port.req_write_o w:dut.u_tage.g_table[[]1].u_port.req_row_o w:dut.u_tage.g_table[[]1].u_port.done_o w:dut.u_tage.g_table[[]1].u_port.done_idx_o w:dut.u_tage.g_table[[]1].u_port.silent_o w:dut.u_tage.g_table[[]1].u_port.hold_o w:dut.u_tage.g_table[[]1].u_port.empty_o w:dut.u_tage.g_table[[]2].u_port.idle_done_o w:dut.u_tage.g_table[[]2].u_port.head_work_o w:dut.u_tage.g_table[[]2].u_port.head_data_o w:dut.u_tage.g_table[[]2].u_port.head_idle_o w:dut.u_tage.g_table[[]2].u_port.req_valid_o w:dut.u_tage.g_table[[]2].u_port.req_write_o w:dut.u_tage.g_table[[]2].u_port.req_row_o w:dut.u_tage.g_table[[]2].u_port.done_o w:dut.u_tage.g_table[[]2].u_port.done_idx_o w:dut.u_tage.g_table[[]2].u_port.silent_o w:dut.u_tage.g_table[[]2].u_port.hold_o w:dut.u_tage.g_table[[]2].u_port.empty_o w:dut.u_tage.g_table[[]3].u_port.idle_done_o w:dut.u_tage.g_table[[]3].u_port.head_work_o w:dut.u_tage.g_table[[]3].u_port.head_data_o w:dut.u_tage.g_table[[]3].u_port.head_idle_o w:dut.u_tage.g_table[[]3].u_port.req_valid_o w:dut.u_tage.g_table[[]3].u_port.req_write_o w:dut.u_tage.g_table[[]3].u_port.req_row_o w:dut.u_tage.g_table[[]3].u_port.done_o w:dut.u_tage.g_table[[]3].u_port.done_idx_o w:dut.u_tage.g_table[[]3].u_port.silent_o w:dut.u_tage.g_table[[]3].u_port.hold_o w:dut.u_tage.g_table[[]3].u_port.empty_o w:dut.u_tage.g_table[[]5].u_port.idle_done_o w:dut.u_tage.g_table[[]5].u_port.head_work_o w:dut.u_tage.g_table[[]5].u_port.head_data_o w:dut.u_tage.g_table[[]5].u_port.head_idle_o w:dut.u_tage.g_table[[]5].u_port.req_valid_o w:dut.u_tage.g_table[[]5].u_port.req_write_o w:dut.u_tage.g_table[[]5].u_port.req_row_o w:dut.u_tage.g_table[[]5].u_port.done_o w:dut.u_tage.g_table[[]5].u_port.done_idx_o w:dut.u_tage.g_table[[]5].u_port.silent_o w:dut.u_tage.g_table[[]5].u_port.hold_o w:dut.u_tage.g_table[[]5].u_port.empty_o
progress_tage5: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_itt.need_o w:dut.u_itt.req_o w:dut.u_itt.done_o w:dut.u_itt.done_idx_o w:dut.u_itt.silent_o w:dut.u_itt.hold_o w:dut.u_itt.empty_o
progress_tage5: cutpoint w:dut.u_tage.g_table[[]0].u_port.idle_done_o w:dut.u_tage.g_table[[]0].u_port.head_work_o w:dut.u_tage.g_table[[]0].u_port.head_data_o w:dut.u_tage.g_table[[]0].u_port.head_idle_o w:dut.u_tage.g_table[[]0].u_port.req_valid_o w:dut.u_tage.g_table[[]0].u_port.req_write_o w:dut.u_tage.g_table[[]0].u_port.req_row_o w:dut.u_tage.g_table[[]0].u_port.done_o w:dut.u_tage.g_table[[]0].u_port.done_idx_o w:dut.u_tage.g_table[[]0].u_port.silent_o w:dut.u_tage.g_table[[]0].u_port.hold_o w:dut.u_tage.g_table[[]0].u_port.empty_o w:dut.u_tage.g_table[[]1].u_port.idle_done_o w:dut.u_tage.g_table[[]1].u_port.head_work_o w:dut.u_tage.g_table[[]1].u_port.head_data_o w:dut.u_tage.g_table[[]1].u_port.head_idle_o w:dut.u_tage.g_table[[]1].u_port.req_valid_o w:dut.u_tage.g_table[[]1].u_port.req_write_o w:dut.u_tage.g_table[[]1].u_port.req_row_o w:dut.u_tage.g_table[[]1].u_port.done_o w:dut.u_tage.g_table[[]1].u_port.done_idx_o w:dut.u_tage.g_table[[]1].u_port.silent_o w:dut.u_tage.g_table[[]1].u_port.hold_o w:dut.u_tage.g_table[[]1].u_port.empty_o w:dut.u_tage.g_table[[]2].u_port.idle_done_o w:dut.u_tage.g_table[[]2].u_port.head_work_o w:dut.u_tage.g_table[[]2].u_port.head_data_o w:dut.u_tage.g_table[[]2].u_port.head_idle_o w:dut.u_tage.g_table[[]2].u_port.req_valid_o w:dut.u_tage.g_table[[]2].u_port.req_write_o w:dut.u_tage.g_table[[]2].u_port.req_row_o w:dut.u_tage.g_table[[]2].u_port.done_o w:dut.u_tage.g_table[[]2].u_port.done_idx_o w:dut.u_tage.g_table[[]2].u_port.silent_o w:dut.u_tage.g_table[[]2].u_port.hold_o w:dut.u_tage.g_table[[]2].u_port.empty_o w:dut.u_tage.g_table[[]3].u_port.idle_done_o w:dut.u_tage.g_table[[]3].u_port.head_work_o w:dut.u_tage.g_table[[]3].u_port.head_data_o w:dut.u_tage.g_table[[]3].u_port.head_idle_o w:dut.u_tage.g_table[[]3].u_port.req_valid_o w:dut.u_tage.g_table[[]3].u_port.req_write_o w:dut.u_tage.g_table[[]3].u_port.req_row_o w:dut.u_tage.g_table[[]3].u_port.done_o w:dut.u_tage.g_table[[]3].u_port.done_idx_o w:dut.u_tage.g_table[[]3].u_port.silent_o w:dut.u_tage.g_table[[]3].u_port.hold_o w:dut.u_tage.g_table[[]3].u_port.empty_o w:dut.u_tage.g_table[[]4].u_port.idle_done_o w:dut.u_tage.g_table[[]4].u_port.head_work_o w:dut.u_tage.g_table[[]4].u_port.head_data_o w:dut.u_tage.g_table[[]4].u_port.head_idle_o w:dut.u_tage.g_table[[]4].u_port.req_valid_o w:dut.u_tage.g_table[[]4].u_port.req_write_o w:dut.u_tage.g_table[[]4].u_port.req_row_o w:dut.u_tage.g_table[[]4].u_port.done_o w:dut.u_tage.g_table[[]4].u_port.done_idx_o w:dut.u_tage.g_table[[]4].u_port.silent_o w:dut.u_tage.g_table[[]4].u_port.hold_o w:dut.u_tage.g_table[[]4].u_port.empty_o
progress_itt0: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.done_o w:dut.u_tage.done_idx_o w:dut.u_tage.silent_o w:dut.u_tage.hold_o
progress_itt0: cutpoint w:dut.u_itt.g_table[[]1].u_port.idle_done_o w:dut.u_itt.g_table[[]1].u_port.head_work_o w:dut.u_itt.g_table[[]1].u_port.head_data_o w:dut.u_itt.g_table[[]1].u_port.head_idle_o w:dut.u_itt.g_table[[]1].u_port.req_valid_o w:dut.u_itt.g_table[[]1].u_port.req_write_o w:dut.u_itt.g_table[[]1].u_port.req_row_o w:dut.u_itt.g_table[[]1].u_port.done_o w:dut.u_itt.g_table[[]1].u_port.done_idx_o w:dut.u_itt.g_table[[]1].u_port.silent_o w:dut.u_itt.g_table[[]1].u_port.hold_o w:dut.u_itt.g_table[[]1].u_port.empty_o w:dut.u_itt.g_table[[]2].u_port.idle_done_o w:dut.u_itt.g_table[[]2].u_port.head_work_o w:dut.u_itt.g_table[[]2].u_port.head_data_o w:dut.u_itt.g_table[[]2].u_port.head_idle_o w:dut.u_itt.g_table[[]2].u_port.req_valid_o w:dut.u_itt.g_table[[]2].u_port.req_write_o w:dut.u_itt.g_table[[]2].u_port.req_row_o w:dut.u_itt.g_table[[]2].u_port.done_o w:dut.u_itt.g_table[[]2].u_port.done_idx_o w:dut.u_itt.g_table[[]2].u_port.silent_o w:dut.u_itt.g_table[[]2].u_port.hold_o w:dut.u_itt.g_table[[]2].u_port.empty_o
progress_itt1: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.done_o w:dut.u_tage.done_idx_o w:dut.u_tage.silent_o w:dut.u_tage.hold_o
progress_itt1: cutpoint w:dut.u_itt.g_table[[]0].u_port.idle_done_o w:dut.u_itt.g_table[[]0].u_port.head_work_o w:dut.u_itt.g_table[[]0].u_port.head_data_o w:dut.u_itt.g_table[[]0].u_port.head_idle_o w:dut.u_itt.g_table[[]0].u_port.req_valid_o w:dut.u_itt.g_table[[]0].u_port.req_write_o w:dut.u_itt.g_table[[]0].u_port.req_row_o w:dut.u_itt.g_table[[]0].u_port.done_o w:dut.u_itt.g_table[[]0].u_port.done_idx_o w:dut.u_itt.g_table[[]0].u_port.silent_o w:dut.u_itt.g_table[[]0].u_port.hold_o w:dut.u_itt.g_table[[]0].u_port.empty_o w:dut.u_itt.g_table[[]2].u_port.idle_done_o w:dut.u_itt.g_table[[]2].u_port.head_work_o w:dut.u_itt.g_table[[]2].u_port.head_data_o w:dut.u_itt.g_table[[]2].u_port.head_idle_o w:dut.u_itt.g_table[[]2].u_port.req_valid_o w:dut.u_itt.g_table[[]2].u_port.req_write_o w:dut.u_itt.g_table[[]2].u_port.req_row_o w:dut.u_itt.g_table[[]2].u_port.done_o w:dut.u_itt.g_table[[]2].u_port.done_idx_o w:dut.u_itt.g_table[[]2].u_port.silent_o w:dut.u_itt.g_table[[]2].u_port.hold_o w:dut.u_itt.g_table[[]2].u_port.empty_o
progress_itt2: cutpoint w:dut.u_btb.req_o w:dut.u_btb.done_o w:dut.u_btb.done_idx_o w:dut.u_btb.hold_o w:dut.u_btb.empty_o w:dut.u_btb.region_upper_o w:dut.u_btb.region_ctx_o w:dut.u_bim.need_o w:dut.u_bim.req_o w:dut.u_bim.done_o w:dut.u_bim.done_idx_o w:dut.u_bim.silent_o w:dut.u_bim.hold_o w:dut.u_bim.empty_o w:dut.u_sc.need_o w:dut.u_sc.req_o w:dut.u_sc.done_o w:dut.u_sc.done_idx_o w:dut.u_sc.silent_o w:dut.u_sc.hold_o w:dut.u_sc.empty_o w:dut.u_tage.need_o w:dut.u_tage.req_o w:dut.u_tage.done_o w:dut.u_tage.done_idx_o w:dut.u_tage.silent_o w:dut.u_tage.hold_o
progress_itt2: cutpoint w:dut.u_itt.g_table[[]0].u_port.idle_done_o w:dut.u_itt.g_table[[]0].u_port.head_work_o w:dut.u_itt.g_table[[]0].u_port.head_data_o w:dut.u_itt.g_table[[]0].u_port.head_idle_o w:dut.u_itt.g_table[[]0].u_port.req_valid_o w:dut.u_itt.g_table[[]0].u_port.req_write_o w:dut.u_itt.g_table[[]0].u_port.req_row_o w:dut.u_itt.g_table[[]0].u_port.done_o w:dut.u_itt.g_table[[]0].u_port.done_idx_o w:dut.u_itt.g_table[[]0].u_port.silent_o w:dut.u_itt.g_table[[]0].u_port.hold_o w:dut.u_itt.g_table[[]0].u_port.empty_o w:dut.u_itt.g_table[[]1].u_port.idle_done_o w:dut.u_itt.g_table[[]1].u_port.head_work_o w:dut.u_itt.g_table[[]1].u_port.head_data_o w:dut.u_itt.g_table[[]1].u_port.head_idle_o w:dut.u_itt.g_table[[]1].u_port.req_valid_o w:dut.u_itt.g_table[[]1].u_port.req_write_o w:dut.u_itt.g_table[[]1].u_port.req_row_o w:dut.u_itt.g_table[[]1].u_port.done_o w:dut.u_itt.g_table[[]1].u_port.done_idx_o w:dut.u_itt.g_table[[]1].u_port.silent_o w:dut.u_itt.g_table[[]1].u_port.hold_o w:dut.u_itt.g_table[[]1].u_port.empty_o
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
ol_progress_checker.sv
ol_progress_bind.sv
ol_update_formal.sv
