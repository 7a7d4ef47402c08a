module fakeram7_256x32 #(
    localparam int unsigned WORDS  = 256,
    localparam int unsigned BITS   = 32,
    localparam int unsigned ADDR_W = 8
) (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [ADDR_W-1:0] addr_in,
    input logic [BITS-1:0] wd_in,
    output logic [BITS-1:0] rd_out
);

  gmb_fakeram #(
      .WORDS(WORDS),
      .BITS (BITS)
  ) u_fakeram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule
