`include "gmb_tb_ports.svh"
`include "gmb_tb_defines.svh"

`ifndef GMB_TABLE_PKG
`define GMB_TABLE_PKG gmb_table_safety_pkg
`endif
`ifndef GMB_BUDGET_RESET
`define GMB_BUDGET_RESET `GMB_TABLE_PKG::BUDGET_RESET
`endif

module gmb_tb_safety
  import gmb_pkg::*;
  import gmb_tb_pkg::FAULT_IDX_W;
  import gmb_tb_pkg::FAULT_KIND_W;
  import gmb_tb_pkg::gmb_fault_t;
  import gmb_tb_pkg::gmb_fault_kind_e;
#(
    parameter int unsigned NUM_MACROS = `GMB_TABLE_PKG::NUM_MACROS,
    parameter int unsigned NUM_CTRLS = `GMB_TABLE_PKG::NUM_CTRLS,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = `GMB_TABLE_PKG::MACRO_CFG,
    parameter int unsigned LINK_STAGES = `GMB_LINK_STAGES,
    parameter int unsigned LOG_DEPTH = `GMB_LOG_DEPTH,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = `GMB_BUDGET_RESET,
    parameter int unsigned FUSE_DELAY_MAX = `GMB_FUSE_DELAY_MAX,
    parameter logic [31:0] FUSE_SEED = `GMB_FUSE_SEED
) (
    input logic rst_n,
    input logic [NUM_CTRLS-1:0] func_rst_n,

    input  logic tms,
    input  logic tdi,
    input  logic trst_n,
    output logic tdo,
    output logic tdo_en,

    input logic PSEL,
    input logic PENABLE,
    input logic PWRITE,
    input logic [REG_ADDR_W-1:0] PADDR,
    input logic [REG_DATA_W-1:0] PWDATA,
    input logic [3:0] PSTRB,
    input logic [2:0] PPROT,
    output logic PREADY,
    output logic [REG_DATA_W-1:0] PRDATA,
    output logic PSLVERR,

    output logic [NUM_CTRLS-1:0] ctrl_done,
    output logic [NUM_CTRLS-1:0] ctrl_pass,
    output logic [NUM_CTRLS-1:0] safety_error,

    input logic [NUM_MACROS-1:0] func_ce,
    input logic [NUM_MACROS-1:0] func_we,
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] func_addr,
    input logic [NUM_MACROS-1:0][DATA_W-1:0] func_wdata,
    input logic [NUM_MACROS-1:0][DATA_W-1:0] func_mask,
    input logic [NUM_MACROS-1:0] func_re,
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] func_raddr,
    output logic [NUM_MACROS-1:0][DATA_W-1:0] func_rdata,
    output logic [NUM_MACROS-1:0] func_stall,
    output logic [NUM_MACROS-1:0] func_ecc_corrected,
    output logic [NUM_MACROS-1:0] func_ecc_uncorrectable,
    output logic [NUM_MACROS-1:0] win_req,
    input logic [NUM_MACROS-1:0] win_gnt,

    `GMB_TB_PORTS
);

  timeunit 1ps; timeprecision 1ps;

  // clk and tck, run from dv/env/clocks.py
  logic clk;
  logic tck;

  gmb_tb_clock u_clk_gen (.clock(clk));

  gmb_tb_clock u_tck_gen (.clock(tck));

  `include "gmb_tb_common.svh"
  `include "gmb_tb_core.svh"

gmb_top_safety #(
      .NUM_MACROS(NUM_MACROS),
      .NUM_CTRLS(NUM_CTRLS),
      .MACRO_CFG(MACRO_CFG),
      .LINK_STAGES(LINK_STAGES),
      .LOG_DEPTH(LOG_DEPTH),
      .BUDGET_RESET(BUDGET_RESET)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .PSEL(PSEL),
      .PENABLE(PENABLE),
      .PWRITE(PWRITE),
      .PADDR(PADDR),
      .PWDATA(PWDATA),
      .PSTRB(PSTRB),
      .PPROT(PPROT),
      .PREADY(PREADY),
      .PRDATA(PRDATA),
      .PSLVERR(PSLVERR),
      .fuse_rd_req(fuse_rd_req),
      .fuse_rd_addr(fuse_rd_addr),
      .fuse_rd_ack(fuse_rd_ack),
      .fuse_rd_data(fuse_rd_data),
      .fuse_pgm_req(fuse_pgm_req),
      .fuse_pgm_addr(fuse_pgm_addr),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_pgm_ack(fuse_pgm_ack),
      .ctrl_done(ctrl_done),
      .ctrl_pass(ctrl_pass),
      .safety_error(safety_error),
      .func_ce(func_ce),
      .func_we(func_we),
      .func_addr(func_addr),
      .func_wdata(func_wdata),
      .func_mask(func_mask),
      .func_re(func_re),
      .func_raddr(func_raddr),
      .func_rdata(func_rdata),
      .func_stall(func_stall),
      .func_ecc_corrected(func_ecc_corrected),
      .func_ecc_uncorrectable(func_ecc_uncorrectable),
      .win_req(win_req),
      .win_gnt(win_gnt),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_wdata(mem_wdata),
      .mem_mask(mem_mask),
      .mem_re(mem_re),
      .mem_raddr(mem_raddr),
      .mem_rdata(mem_rdata),
      .mem_spare_row_en(mem_spare_row_en),
      .mem_spare_row_addr(mem_spare_row_addr),
      .mem_spare_col_en(mem_spare_col_en),
      .mem_spare_col_addr(mem_spare_col_addr)
  );

  gmb_tb_apb_chk #(
      .NUM_CTRLS (NUM_CTRLS),
      .NUM_MACROS(NUM_MACROS)
  ) u_apb_chk (
      .clk(clk),
      .check_en(tb_check_en),
      .PSEL(PSEL),
      .PENABLE(PENABLE),
      .PWRITE(PWRITE),
      .PREADY(PREADY),
      .PRDATA(PRDATA),
      .PSLVERR(PSLVERR),
      .safety_error(safety_error),
      .win_req(win_req)
  );

endmodule
