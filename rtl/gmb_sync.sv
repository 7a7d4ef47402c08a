module gmb_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] sync_in,
    output logic [WIDTH-1:0] sync_out
);

  // bit-wise synchronizer: only levels and gray-coded buses may cross through it
  logic [STAGES-1:0][WIDTH-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= {STAGES{RESET_VALUE}};
    end else begin
      sync_q[0] <= sync_in;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        sync_q[stage] <= sync_q[stage-1];
      end
    end
  end

  assign sync_out = sync_q[STAGES-1];

endmodule
