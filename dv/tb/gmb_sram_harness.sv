`ifndef GMB_TABLE_PKG
`define GMB_TABLE_PKG gmb_table_small_pkg
`endif
`ifndef GMB_LINK_STAGES
`define GMB_LINK_STAGES 1
`endif
`ifndef GMB_LOG_DEPTH
`define GMB_LOG_DEPTH 64
`endif
`ifndef GMB_BUDGET_RESET
`define GMB_BUDGET_RESET 16'hFFFF
`endif

module gmb_sram_harness
  import gmb_pkg::*;
  import gmb_tb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = `GMB_TABLE_PKG::NUM_MACROS,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = `GMB_TABLE_PKG::MACRO_CFG
) (
    input logic clk,
    input logic tb_check_en,

    input logic [NUM_MACROS-1:0] mem_ce,
    input logic [NUM_MACROS-1:0] mem_we,
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_addr,
    input logic [NUM_MACROS-1:0][DATA_W-1:0] mem_wdata,
    input logic [NUM_MACROS-1:0][DATA_W-1:0] mem_mask,
    output logic [NUM_MACROS-1:0][DATA_W-1:0] mem_rdata,
    input logic [NUM_MACROS-1:0][SPARE_MAX-1:0] mem_spare_row_en,
    input logic [NUM_MACROS-1:0][SPARE_MAX-1:0][ROW_W-1:0] mem_spare_row_addr,
    input logic [NUM_MACROS-1:0][SPARE_MAX-1:0] mem_spare_col_en,
    input logic [NUM_MACROS-1:0][SPARE_MAX-1:0][BIT_IDX_W-1:0] mem_spare_col_addr,

    input logic tb_fault_we,
    input logic [MACRO_IDX_W-1:0] tb_fault_macro,
    input logic [FAULT_IDX_W-1:0] tb_fault_index,
    input logic [FAULT_KIND_W-1:0] tb_fault_kind,
    input logic [ADDR_W-1:0] tb_fault_addr_a,
    input logic [BIT_IDX_W-1:0] tb_fault_bit_a,
    input logic [ADDR_W-1:0] tb_fault_addr_v,
    input logic [BIT_IDX_W-1:0] tb_fault_bit_v,
    input logic tb_fault_value,
    input logic [31:0] tb_fault_cycles,

    input logic tb_bd_we,
    input logic tb_bd_fill,
    input logic tb_bd_clear,
    input logic [MACRO_IDX_W-1:0] tb_bd_macro,
    input logic [ADDR_W-1:0] tb_bd_addr,
    input logic [DATA_W-1:0] tb_bd_wdata,
    output logic [DATA_W-1:0] tb_bd_rdata
);

  logic [NUM_MACROS-1:0][DATA_W-1:0] bd_rdata;
  gmb_fault_t tb_fault;

  assign tb_fault = '{
          kind: gmb_fault_kind_e'(tb_fault_kind),
          addr_a: tb_fault_addr_a,
          bit_a: tb_fault_bit_a,
          addr_v: tb_fault_addr_v,
          bit_v: tb_fault_bit_v,
          value: tb_fault_value,
          cycles: tb_fault_cycles
      };

  for (genvar m = 0; m < NUM_MACROS; m++) begin : g_macro
    gmb_sram_model #(
        .DEPTH(int'(MACRO_CFG[m].depth)),
        .WIDTH(int'(MACRO_CFG[m].width)),
        .READ_LATENCY(int'(MACRO_CFG[m].read_latency)),
        .COL_MUX_LOG2(int'(MACRO_CFG[m].col_mux_log2)),
        .SPARE_ROWS(int'(MACRO_CFG[m].spare_rows)),
        .SPARE_COLS(int'(MACRO_CFG[m].spare_cols)),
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

endmodule
