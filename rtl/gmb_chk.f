rtl/gmb_chk_pkg.sv
rtl/gmb_sync_chk.sv
rtl/gmb_reset_sync_chk.sv
rtl/gmb_tck_bridge_chk.sv
rtl/gmb_regs_chk.sv
rtl/gmb_ecc_record_chk.sv
rtl/gmb_fail_slots_chk.sv
rtl/gmb_fail_pool_chk.sv
rtl/gmb_log_fifo_chk.sv
rtl/gmb_diag_log_chk.sv
rtl/gmb_scheduler_chk.sv
rtl/gmb_issue_chk.sv
rtl/gmb_addr_gen_chk.sv
rtl/gmb_fail_fifo_chk.sv
rtl/gmb_lane_chk.sv
rtl/gmb_collar_chk.sv
rtl/gmb_ecc_dec_chk.sv
rtl/gmb_ecc_enc_chk.sv
rtl/gmb_mem_wrap_chk.sv
rtl/gmb_bira_chk.sv
rtl/gmb_repair_seg_chk.sv
rtl/gmb_mem_wrap_bind.sv
rtl/gmb_apb_chk.sv
rtl/gmb_powerup_chk.sv
rtl/gmb_fault_report_chk.sv
rtl/gmb_safety_bind.sv
rtl/gmb_online_chk.sv
rtl/gmb_online_bind.sv
rtl/gmb_fuse_ctrl_chk.sv
rtl/gmb_fuse_ctrl_bind.sv
