module gmb_reset_sync_chk (
    input logic clk,
    input logic rst_n,
    input logic sync_rst_n
);

  assert property (@(posedge clk) !rst_n |-> !sync_rst_n);
  assert property (@(posedge clk) $rose(sync_rst_n) |-> $past(rst_n));

endmodule

bind gmb_reset_sync gmb_reset_sync_chk u_reset_sync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sync_rst_n(sync_rst_n)
);
