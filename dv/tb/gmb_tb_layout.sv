`include "gmb_tb_ports.svh"
`include "gmb_tb_defines.svh"

module gmb_tb_layout
  import gmb_pkg::*;
  import gmb_tb_pkg::FAULT_IDX_W;
  import gmb_tb_pkg::FAULT_KIND_W;
  import gmb_tb_pkg::gmb_fault_t;
  import gmb_tb_pkg::gmb_fault_kind_e;
#(
    // the layout top's own settings, which a netlist of it keeps
    parameter int unsigned NUM_MACROS = gmb_table_layout_pkg::NUM_MACROS,
    parameter int unsigned NUM_CTRLS = gmb_table_layout_pkg::NUM_CTRLS,
    parameter int unsigned LINK_STAGES = 1,
    parameter int unsigned LOG_DEPTH = 64,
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

  // functional ports of the layout top, narrower than the hub's
  localparam int unsigned FUNC_ADDR_W = 11;
  localparam int unsigned FUNC_DATA_W = 62;

  logic [NUM_MACROS-1:0][FUNC_ADDR_W-1:0] layout_func_addr;
  logic [NUM_MACROS-1:0][FUNC_ADDR_W-1:0] layout_func_raddr;
  logic [NUM_MACROS-1:0][FUNC_DATA_W-1:0] layout_func_wdata;
  logic [NUM_MACROS-1:0][FUNC_DATA_W-1:0] layout_func_rdata;

  for (genvar m = 0; m < NUM_MACROS; m++) begin : g_func
    assign layout_func_addr[m]  = func_addr[m][FUNC_ADDR_W-1:0];
    assign layout_func_raddr[m] = func_raddr[m][FUNC_ADDR_W-1:0];
    assign layout_func_wdata[m] = func_wdata[m][FUNC_DATA_W-1:0];
    assign func_rdata[m]        = DATA_W'(layout_func_rdata[m]);
  end

  `include "gmb_tb_common.svh"

gmb_top_layout u_dut (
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
      .func_addr(layout_func_addr),
      .func_wdata(layout_func_wdata),
      .func_re(func_re),
      .func_raddr(layout_func_raddr),
      .func_rdata(layout_func_rdata),
      .func_stall(func_stall),
      .func_ecc_corrected(func_ecc_corrected),
      .func_ecc_uncorrectable(func_ecc_uncorrectable),
      .win_req(win_req),
      .win_gnt(win_gnt)
  );

  // Back door read data of each macro model, driven by gmb_tb_layout_link, which is bound
  // into every model, so the testbench needs no path into the layout top or its netlist.
  wire [DATA_W-1:0] bd_rdata[NUM_MACROS];

  assign tb_bd_rdata = (tb_bd_macro < NUM_MACROS) ? bd_rdata[tb_bd_macro] : '0;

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
