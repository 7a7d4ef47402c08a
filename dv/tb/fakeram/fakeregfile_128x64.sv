module fakeregfile_128x64 #(
    localparam int unsigned WORDS  = 128,
    localparam int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = 7
) (
    input logic wclk,
    input logic wen_in,
    input logic [ADDR_W-1:0] waddr_in,
    input logic [BITS-1:0] wdata_in,
    input logic [BITS-1:0] wmask_in,
    input logic rclk,
    input logic ren_in,
    input logic [ADDR_W-1:0] raddr_in,
    output logic [BITS-1:0] rdata_out
);

  gmb_fakeregfile #(
      .WORDS(WORDS),
      .BITS (BITS)
  ) u_fakeregfile (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
