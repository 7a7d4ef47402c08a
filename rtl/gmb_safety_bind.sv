bind gmb_apb gmb_apb_chk u_apb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .apb_regs_valid(apb_regs_valid),
    .regs_apb_ready(regs_apb_ready),
    .regs_apb_rsp_valid(regs_apb_rsp_valid),
    .held(state_q == APB_HELD),
    .held_error(held_error_q),
    .held_rdata(held_rdata_q)
);
