bind gmb_fuse_ctrl gmb_fuse_ctrl_chk #(
    .NUM_MACROS (NUM_MACROS),
    .MACRO_CFG  (MACRO_CFG),
    .LINK_STAGES(LINK_STAGES)
) u_fuse_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .busy(fuse_access_status.busy),
    .fuse_rd_req(fuse_rd_req),
    .fuse_rd_addr(fuse_rd_addr),
    .fuse_rd_ack(fuse_rd_ack),
    .fuse_pgm_req(fuse_pgm_req),
    .fuse_pgm_addr(fuse_pgm_addr),
    .fuse_pgm_bit(fuse_pgm_bit),
    .fuse_pgm_ack(fuse_pgm_ack),
    .fuse_wrap_shift(fuse_wrap_shift),
    .fuse_wrap_capture(fuse_wrap_capture),
    .fuse_wrap_update(fuse_wrap_update),
    .fuse_wrap_update_all(fuse_wrap_update_all),
    .record_col(record_col_q),
    .record_col_table(RECORD_IS_COL[record_q])
);
