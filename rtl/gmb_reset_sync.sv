module gmb_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  // asynchronous assert, synchronous release
  logic [STAGES-1:0] release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[STAGES-2:0], 1'b1};
    end
  end

  assign sync_rst_n = release_q[STAGES-1];

endmodule
