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

bind gmb_core gmb_powerup_chk #(
    .NUM_MACROS(NUM_MACROS),
    .NUM_CTRLS(NUM_CTRLS),
    .MACRO_CFG(MACRO_CFG),
    .LINK_STAGES(LINK_STAGES),
    .SAFETY(SAFETY)
) u_powerup_chk (
    .clk(clk),
    .rst_n(hub_rst_n),
    .due(u_hub.powerup_hub_due),
    .powerup_run(u_hub.sched_powerup_run),
    .release_sent(u_hub.powerup_wrap_release),
    .func_stall(func_stall)
);
