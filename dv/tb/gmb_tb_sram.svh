// verilog_syntax: parse-as-module-body
// One SRAM model per macro of MACRO_CFG on the mem_* nets, with the fault table and back
// door selected by macro index. The tests reach each model as g_macro[m].u_sram.
logic [NUM_MACROS-1:0][DATA_W-1:0] bd_rdata;

for (genvar m = 0; m < NUM_MACROS; m++) begin : g_macro
  gmb_sram_model #(
      .DEPTH(int'(MACRO_CFG[m].depth)),
      .WIDTH(int'(MACRO_CFG[m].width)),
      .READ_LATENCY(int'(MACRO_CFG[m].read_latency)),
      .COL_MUX_LOG2(int'(MACRO_CFG[m].col_mux_log2)),
      .SPARE_ROWS(int'(MACRO_CFG[m].spare_rows)),
      .SPARE_COLS(int'(MACRO_CFG[m].spare_cols)),
      .PORTS(int'(MACRO_CFG[m].ports)),
      .SCRAMBLE(MACRO_CFG[m].scramble)
  ) u_sram (
      .clk(clk),
      .check_en(tb_check_en),
      .ce(mem_ce[m]),
      .we(mem_we[m]),
      .addr(mem_addr[m]),
      .wdata(mem_wdata[m]),
      .mask(mem_mask[m]),
      .rdata(mem_rdata[m]),
      .re(mem_re[m]),
      .raddr(mem_raddr[m]),
      .spare_row_en(mem_spare_row_en[m]),
      .spare_row_addr(mem_spare_row_addr[m]),
      .spare_col_en(mem_spare_col_en[m]),
      .spare_col_addr(mem_spare_col_addr[m]),
      .fault_we(tb_fault_we && tb_fault_macro == m),
      .fault_index(tb_fault_index),
      .fault_data(tb_fault),
      .bd_we(tb_bd_we && tb_bd_macro == m),
      .bd_fill(tb_bd_fill && tb_bd_macro == m),
      .bd_clear(tb_bd_clear && tb_bd_macro == m),
      .bd_addr(tb_bd_addr),
      .bd_wdata(tb_bd_wdata),
      .bd_rdata(bd_rdata[m])
  );
end

assign tb_bd_rdata = (tb_bd_macro < NUM_MACROS) ? bd_rdata[tb_bd_macro] : '0;
