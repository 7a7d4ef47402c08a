rtl/gmb_pkg.sv
rtl/cfg/gmb_table_full_pkg.sv
rtl/cfg/gmb_table_layout_pkg.sv
rtl/gmb_pipe.sv
rtl/gmb_sync.sv
rtl/gmb_reset_sync.sv
rtl/gmb_ram_2p.sv
rtl/gmb_tap.sv
rtl/gmb_tdr_shift.sv
rtl/gmb_tdr_reg_access.sv
rtl/gmb_tdr_log.sv
rtl/gmb_tck_bridge.sv
rtl/gmb_regs_pkg.sv
rtl/gmb_regs_stage.sv
rtl/gmb_regs_run.sv
rtl/gmb_regs_log.sv
rtl/gmb_regs_safety.sv
rtl/gmb_regs.sv
rtl/gmb_apb.sv
rtl/gmb_access.sv
rtl/gmb_algo_store.sv
rtl/gmb_fail_slots.sv
rtl/gmb_fail_pool.sv
rtl/gmb_diag_group.sv
rtl/gmb_log_fifo.sv
rtl/gmb_diag_log.sv
rtl/gmb_controller.sv
rtl/gmb_scheduler.sv
rtl/gmb_fuse_port.sv
rtl/gmb_fuse_ctrl.sv
rtl/gmb_powerup.sv
rtl/gmb_fault_report.sv
rtl/gmb_online_pkg.sv
rtl/gmb_online_seq.sv
rtl/gmb_online_sig.sv
rtl/gmb_online.sv
rtl/gmb_ecc_record.sv
rtl/gmb_hub.sv
rtl/gmb_data_gen.sv
rtl/gmb_addr_gen.sv
rtl/gmb_sequencer.sv
rtl/gmb_issue.sv
rtl/gmb_fail_fifo.sv
rtl/gmb_compare.sv
rtl/gmb_ecc_enc.sv
rtl/gmb_ecc_dec.sv
rtl/gmb_collar.sv
rtl/gmb_lane.sv
rtl/gmb_bira_encode.sv
rtl/gmb_bira_queue.sv
rtl/gmb_bira_loop.sv
rtl/gmb_bira_search.sv
rtl/gmb_bira.sv
rtl/gmb_repair_seg.sv
rtl/gmb_mem_wrap.sv
rtl/gmb_core.sv
rtl/gmb_top_safety.sv
rtl/layout/gmb_repair_shell.sv
rtl/layout/gmb_repair_row.sv
rtl/layout/gmb_repair_col.sv
rtl/layout/gmb_repair_shell_2p.sv
rtl/layout/gmb_layout_ram.sv
rtl/layout/gmb_layout_ram_2p.sv
rtl/layout/gmb_top_layout.sv
