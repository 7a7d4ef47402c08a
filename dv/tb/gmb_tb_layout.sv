`ifndef GMB_FUSE_DELAY_MAX
`define GMB_FUSE_DELAY_MAX 4
`endif
`ifndef GMB_FUSE_SEED
`define GMB_FUSE_SEED 1
`endif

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
    output logic [NUM_MACROS-1:0][DATA_W-1:0] func_rdata,
    output logic [NUM_MACROS-1:0] func_stall,
    output logic [NUM_MACROS-1:0] win_req,
    input logic [NUM_MACROS-1:0] win_gnt,

    input logic tb_check_en,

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
    output logic [DATA_W-1:0] tb_bd_rdata,

    input logic tb_fuse_fault_we,
    input logic [FUSE_ADDR_W-1:0] tb_fuse_fault_addr,
    input logic [FUSE_DATA_W-1:0] tb_fuse_fault_no_pgm,
    input logic [FUSE_DATA_W-1:0] tb_fuse_fault_read_one,
    input logic tb_fuse_bd_we,
    input logic tb_fuse_bd_clear,
    input logic [FUSE_ADDR_W-1:0] tb_fuse_bd_addr,
    input logic [FUSE_DATA_W-1:0] tb_fuse_bd_wdata,
    output logic [FUSE_DATA_W-1:0] tb_fuse_bd_rdata,
    output logic [31:0] tb_fuse_rd_count,
    output logic [31:0] tb_fuse_pgm_count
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
  logic [NUM_MACROS-1:0][FUNC_DATA_W-1:0] layout_func_wdata;
  logic [NUM_MACROS-1:0][FUNC_DATA_W-1:0] layout_func_rdata;
  logic [NUM_MACROS-1:0][DATA_W-1:0] bd_rdata;

  for (genvar m = 0; m < NUM_MACROS; m++) begin : g_func
    assign layout_func_addr[m]  = func_addr[m][FUNC_ADDR_W-1:0];
    assign layout_func_wdata[m] = func_wdata[m][FUNC_DATA_W-1:0];
    assign func_rdata[m]        = DATA_W'(layout_func_rdata[m]);
  end

  // fuse port
  logic fuse_rd_req;
  logic [FUSE_ADDR_W-1:0] fuse_rd_addr;
  logic fuse_rd_ack;
  logic [FUSE_DATA_W-1:0] fuse_rd_data;
  logic fuse_pgm_req;
  logic [FUSE_ADDR_W-1:0] fuse_pgm_addr;
  logic [FUSE_BIT_W-1:0] fuse_pgm_bit;
  logic fuse_pgm_ack;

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

  // tdo and tdo_en of the last rising edge of tck, read by the TAP master at the falling edge
  logic [1:0] tb_tdo_sample;

  always @(posedge tck) tb_tdo_sample <= {tdo_en, tdo};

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
      .func_rdata(layout_func_rdata),
      .func_stall(func_stall),
      .win_req(win_req),
      .win_gnt(win_gnt)
  );

  gmb_efuse_model #(
      .WORDS(FUSE_WORDS),
      .ACK_DELAY_MAX(FUSE_DELAY_MAX),
      .SEED(FUSE_SEED)
  ) u_efuse (
      .clk(clk),
      .rst_n(rst_n),
      .check_en(tb_check_en),
      .rd_req(fuse_rd_req),
      .rd_addr(fuse_rd_addr),
      .rd_ack(fuse_rd_ack),
      .rd_data(fuse_rd_data),
      .pgm_req(fuse_pgm_req),
      .pgm_addr(fuse_pgm_addr),
      .pgm_bit(fuse_pgm_bit),
      .pgm_ack(fuse_pgm_ack),
      .fault_we(tb_fuse_fault_we),
      .fault_addr(tb_fuse_fault_addr),
      .fault_no_pgm(tb_fuse_fault_no_pgm),
      .fault_read_one(tb_fuse_fault_read_one),
      .bd_we(tb_fuse_bd_we),
      .bd_clear(tb_fuse_bd_clear),
      .bd_addr(tb_fuse_bd_addr),
      .bd_wdata(tb_fuse_bd_wdata),
      .bd_rdata(tb_fuse_bd_rdata),
      .rd_count(tb_fuse_rd_count),
      .pgm_count(tb_fuse_pgm_count)
  );

  // fault tables and backdoor of the macro models, reached through the layout top's
  // instances, which keep their names in its netlist
  assign u_dut.u_ram0.u_fakeram.check_en = tb_check_en;
  assign u_dut.u_ram0.u_fakeram.fault_we = tb_fault_we && tb_fault_macro == MACRO_IDX_W'(0);
  assign u_dut.u_ram0.u_fakeram.fault_index = tb_fault_index;
  assign u_dut.u_ram0.u_fakeram.fault_data = tb_fault;
  assign u_dut.u_ram0.u_fakeram.bd_we = tb_bd_we && tb_bd_macro == MACRO_IDX_W'(0);
  assign u_dut.u_ram0.u_fakeram.bd_fill = tb_bd_fill && tb_bd_macro == MACRO_IDX_W'(0);
  assign u_dut.u_ram0.u_fakeram.bd_clear = tb_bd_clear && tb_bd_macro == MACRO_IDX_W'(0);
  assign u_dut.u_ram0.u_fakeram.bd_addr = tb_bd_addr;
  assign u_dut.u_ram0.u_fakeram.bd_wdata = tb_bd_wdata;
  assign bd_rdata[0] = u_dut.u_ram0.u_fakeram.bd_rdata;

  assign u_dut.u_ram1.u_fakeram.check_en = tb_check_en;
  assign u_dut.u_ram1.u_fakeram.fault_we = tb_fault_we && tb_fault_macro == MACRO_IDX_W'(1);
  assign u_dut.u_ram1.u_fakeram.fault_index = tb_fault_index;
  assign u_dut.u_ram1.u_fakeram.fault_data = tb_fault;
  assign u_dut.u_ram1.u_fakeram.bd_we = tb_bd_we && tb_bd_macro == MACRO_IDX_W'(1);
  assign u_dut.u_ram1.u_fakeram.bd_fill = tb_bd_fill && tb_bd_macro == MACRO_IDX_W'(1);
  assign u_dut.u_ram1.u_fakeram.bd_clear = tb_bd_clear && tb_bd_macro == MACRO_IDX_W'(1);
  assign u_dut.u_ram1.u_fakeram.bd_addr = tb_bd_addr;
  assign u_dut.u_ram1.u_fakeram.bd_wdata = tb_bd_wdata;
  assign bd_rdata[1] = u_dut.u_ram1.u_fakeram.bd_rdata;

  assign u_dut.u_ram2.u_fakeram.check_en = tb_check_en;
  assign u_dut.u_ram2.u_fakeram.fault_we = tb_fault_we && tb_fault_macro == MACRO_IDX_W'(2);
  assign u_dut.u_ram2.u_fakeram.fault_index = tb_fault_index;
  assign u_dut.u_ram2.u_fakeram.fault_data = tb_fault;
  assign u_dut.u_ram2.u_fakeram.bd_we = tb_bd_we && tb_bd_macro == MACRO_IDX_W'(2);
  assign u_dut.u_ram2.u_fakeram.bd_fill = tb_bd_fill && tb_bd_macro == MACRO_IDX_W'(2);
  assign u_dut.u_ram2.u_fakeram.bd_clear = tb_bd_clear && tb_bd_macro == MACRO_IDX_W'(2);
  assign u_dut.u_ram2.u_fakeram.bd_addr = tb_bd_addr;
  assign u_dut.u_ram2.u_fakeram.bd_wdata = tb_bd_wdata;
  assign bd_rdata[2] = u_dut.u_ram2.u_fakeram.bd_rdata;

  assign u_dut.u_ram3.u_fakeram.check_en = tb_check_en;
  assign u_dut.u_ram3.u_fakeram.fault_we = tb_fault_we && tb_fault_macro == MACRO_IDX_W'(3);
  assign u_dut.u_ram3.u_fakeram.fault_index = tb_fault_index;
  assign u_dut.u_ram3.u_fakeram.fault_data = tb_fault;
  assign u_dut.u_ram3.u_fakeram.bd_we = tb_bd_we && tb_bd_macro == MACRO_IDX_W'(3);
  assign u_dut.u_ram3.u_fakeram.bd_fill = tb_bd_fill && tb_bd_macro == MACRO_IDX_W'(3);
  assign u_dut.u_ram3.u_fakeram.bd_clear = tb_bd_clear && tb_bd_macro == MACRO_IDX_W'(3);
  assign u_dut.u_ram3.u_fakeram.bd_addr = tb_bd_addr;
  assign u_dut.u_ram3.u_fakeram.bd_wdata = tb_bd_wdata;
  assign bd_rdata[3] = u_dut.u_ram3.u_fakeram.bd_rdata;

  assign tb_bd_rdata = (tb_bd_macro < NUM_MACROS) ? bd_rdata[tb_bd_macro] : '0;

  // APB4 rules on the slave side
  logic apb_done;
  logic apb_read_done;

  assign apb_done = PSEL && PENABLE && PREADY;
  assign apb_read_done = apb_done && !PWRITE;

  assert property (@(posedge clk) disable iff (!tb_check_en) apb_done |-> !$isunknown(PSLVERR))
  else $error("PSLVERR unknown with PREADY");

  assert property (@(posedge clk) disable iff (!tb_check_en)
                   apb_read_done && !PSLVERR |-> !$isunknown(
      PRDATA
  ))
  else $error("PRDATA unknown in a read response");

  assert property (@(posedge clk) disable iff (!tb_check_en) apb_read_done && PSLVERR |-> PRDATA == '0)
  else $error("PRDATA not 0 with PSLVERR");

  assert property (@(posedge clk) disable iff (!tb_check_en) !$isunknown(safety_error))
  else $error("X on safety_error");

  assert property (@(posedge clk) disable iff (!tb_check_en) !$isunknown(win_req))
  else $error("X on win_req");

endmodule
