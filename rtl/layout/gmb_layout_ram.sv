module gmb_layout_ram #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned BITS   = 32,
    localparam int unsigned ADDR_W = (WORDS <= 2) ? 1 : $clog2(WORDS)
) (
    input logic clk,
    input logic ce,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [BITS-1:0] wdata,
    output logic [BITS-1:0] rdata
);

  // platform macro of the size
  if (WORDS == 256 && BITS == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (WORDS == 256 && BITS == 34) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (WORDS == 2048 && BITS == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (WORDS == 128 && BITS == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else begin : g_none
    $error("%m: the platform has no %0d x %0d macro", WORDS, BITS);
  end

endmodule
