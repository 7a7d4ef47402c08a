module gmb_sync_chk #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] sync_in,
    input logic [WIDTH-1:0] sync_out
);

  localparam int unsigned COUNT_W = $clog2(STAGES + 1);

  logic [COUNT_W-1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != COUNT_W'(STAGES)) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  // the output is the input STAGES clocks earlier
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q == COUNT_W'(STAGES) |-> sync_out == $past(
      sync_in, STAGES
  ));

  // a bus crosses only gray-coded, one bit per clock at most
  if (WIDTH > 1) begin : g_gray
    assert property (@(posedge clk) disable iff (!rst_n) settled_q != '0 |-> $countones(
        sync_in ^ $past(sync_in)
    ) <= 1);
  end

endmodule


bind gmb_sync gmb_sync_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_sync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sync_in(sync_in),
    .sync_out(sync_out)
);
