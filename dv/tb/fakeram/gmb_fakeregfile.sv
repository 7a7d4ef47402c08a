module gmb_fakeregfile
  import gmb_pkg::*;
  import gmb_tb_pkg::*;
#(
    parameter int unsigned WORDS = 128,
    parameter int unsigned BITS = 64,
    localparam int unsigned RAM_ADDR_W = $clog2(WORDS)
) (
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [RAM_ADDR_W-1:0] waddr_in,
    input  logic [      BITS-1:0] wdata_in,
    input  logic [      BITS-1:0] wmask_in,
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [RAM_ADDR_W-1:0] raddr_in,
    output logic [      BITS-1:0] rdata_out
);

  // testbench side, driven through the hierarchy by the testbench top, because the macro
  // has no pins for it
  `include "gmb_fakeram_side.svh"

  logic [DATA_W-1:0] rdata;

  // Both ports run on wclk. The layout build drives rclk from the same clock, and the
  // check below stops a run in which the two differ at a rising edge of wclk.
  logic unused_rclk;

  assign unused_rclk = rclk;

  always @(negedge wclk) begin
    if (check_en === 1'b1 && rclk !== 1'b0) $error("%m: rclk is not the clock of wclk");
  end

  // one write port with a bit mask and one read port, no spares; a read returns its word
  // for the cycle after the edge, and a read of the word being written is unknown
  gmb_sram_model #(
      .DEPTH(WORDS),
      .WIDTH(BITS),
      .READ_LATENCY(1),
      .PORTS(2)
  ) u_sram (
      .clk(wclk),
      .check_en(check_en === 1'b1),
      .ce(wen_in),
      .we(wen_in),
      .addr(ADDR_W'(waddr_in)),
      .wdata(DATA_W'(wdata_in)),
      .mask(DATA_W'(wmask_in)),
      .rdata(rdata),
      .re(ren_in),
      .raddr(ADDR_W'(raddr_in)),
      .spare_row_en('0),
      .spare_row_addr('0),
      .spare_col_en('0),
      .spare_col_addr('0),
      .fault_we(fault_we === 1'b1),
      .fault_index(fault_index),
      .fault_data(fault_data),
      .bd_we(bd_we === 1'b1),
      .bd_fill(bd_fill === 1'b1),
      .bd_clear(bd_clear === 1'b1),
      .bd_addr(bd_addr),
      .bd_wdata(bd_wdata),
      .bd_rdata(bd_rdata)
  );

  assign rdata_out = rdata[BITS-1:0];

endmodule
