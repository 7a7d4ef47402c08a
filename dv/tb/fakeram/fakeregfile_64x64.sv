module fakeregfile_64x64 #(
    localparam int unsigned WORDS  = 64,
    localparam int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = 6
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

  logic [BITS-1:0] mem[WORDS];

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      for (int unsigned b = 0; b < BITS; b++) begin
        if (wmask_in[b] === 1'b1) mem[waddr_in][b] <= wdata_in[b];
        else if (wmask_in[b] !== 1'b0) mem[waddr_in][b] <= 1'bx;
      end
    end else if (wen_in !== 1'b0) begin
      for (int unsigned a = 0; a < WORDS; a++) mem[a] <= 'x;
    end
  end

  // read data lasts for the cycle after the read, and a read of the word being written
  // is unknown, because the Liberty model defines neither
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in === 1'b1 && waddr_in == raddr_in)) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end

endmodule
