module gmb_layout_ram_2p #(
    parameter  int unsigned WORDS  = 128,
    parameter  int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = (WORDS <= 2) ? 1 : $clog2(WORDS)
) (
    input logic clk,
    input logic write_en,
    input logic [ADDR_W-1:0] write_addr,
    input logic [BITS-1:0] write_data,
    input logic read_en,
    input logic [ADDR_W-1:0] read_addr,
    output logic [BITS-1:0] read_data
);

  // platform register file of the size, both ports on clk; every write stores the whole word
  if (WORDS == 128 && BITS == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .wclk(clk),
        .wen_in(write_en),
        .waddr_in(write_addr),
        .wdata_in(write_data),
        .wmask_in({BITS{1'b1}}),
        .rclk(clk),
        .ren_in(read_en),
        .raddr_in(read_addr),
        .rdata_out(read_data)
    );
  end else begin : g_none
    $error("%m: the platform has no %0d x %0d register file", WORDS, BITS);
  end

endmodule
