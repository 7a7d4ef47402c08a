module gmb_fakeram
  import gmb_pkg::*;
  import gmb_tb_pkg::*;
#(
    parameter int unsigned WORDS = 256,
    parameter int unsigned BITS = 32,
    localparam int unsigned RAM_ADDR_W = $clog2(WORDS)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [RAM_ADDR_W-1:0] addr_in,
    input  logic [      BITS-1:0] wd_in,
    output logic [      BITS-1:0] rd_out
);

  // testbench side, driven through the hierarchy by the testbench top, because the macro
  // has no pins for it
  `include "gmb_fakeram_side.svh"

  logic [DATA_W-1:0] rdata;

  // the macro has no write mask and no spares: every write stores the whole word
  gmb_sram_model #(
      .DEPTH(WORDS),
      .WIDTH(BITS),
      .READ_LATENCY(1)
  ) u_sram (
      .clk(clk),
      .check_en(check_en === 1'b1),
      .ce(ce_in),
      .we(we_in),
      .addr(ADDR_W'(addr_in)),
      .wdata(DATA_W'(wd_in)),
      .mask('1),
      .rdata(rdata),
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

  assign rd_out = rdata[BITS-1:0];

endmodule
