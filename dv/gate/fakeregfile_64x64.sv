module fakeregfile_64x64 #(
    localparam int unsigned WORDS  = 64,
    localparam int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = 6
) (
    input logic rclk,
    input logic wclk,
    output logic [BITS-1:0] rdata_out,
    input logic wen_in,
    input logic ren_in,
    input logic [ADDR_W-1:0] raddr_in,
    input logic [ADDR_W-1:0] waddr_in,
    input logic [BITS-1:0] wdata_in,
    input logic [BITS-1:0] wmask_in
);

  logic [BITS-1:0] word_q[WORDS];

  // write port
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      word_q[waddr_in] <= (word_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The read data is given only for the cycle after a read, so a cycle without ren_in
  // reads as unknown. A read of the word under write returns the old word.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= word_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
