`ifndef GMB_TABLE_PKG
`define GMB_TABLE_PKG gmb_table_small_pkg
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
    input logic [NUM_MACROS-1:0] mem_re,
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_raddr,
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

  `include "gmb_tb_fault.svh"
  `include "gmb_tb_sram.svh"

endmodule
