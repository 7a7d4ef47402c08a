`ifdef GMB_COVER

bind gmb_tb_safety gmb_tb_cover_top #(
    .NUM_MACROS (NUM_MACROS),
    .MACRO_CFG  (MACRO_CFG),
    .LINK_STAGES(LINK_STAGES)
) u_cover_top (
    .clk(clk),
    .tb_fault_we(tb_fault_we),
    .tb_fault_macro(tb_fault_macro),
    .tb_fault_index(tb_fault_index),
    .tb_fault_kind(tb_fault_kind),
    .tb_fault_addr_a(tb_fault_addr_a),
    .tb_fault_addr_v(tb_fault_addr_v),
    .mem_ce(mem_ce),
    .mem_we(mem_we),
    .mem_addr(mem_addr),
    .mem_re(mem_re),
    .mem_raddr(mem_raddr)
);

bind gmb_tb_safety gmb_tb_cover_ecc #(
    .NUM_MACROS(NUM_MACROS),
    .MACRO_CFG (MACRO_CFG)
) u_cover_ecc (.clk(clk));

`endif
