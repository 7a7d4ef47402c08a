module gmb_pipe #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] pipe_in,
    output logic [WIDTH-1:0] pipe_out
);

  if (STAGES == 0) begin : g_wire
    assign pipe_out = pipe_in;
  end else begin : g_stages
    logic [STAGES-1:0][WIDTH-1:0] stage_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q <= '0;
      end else begin
        stage_q[0] <= pipe_in;
        for (int unsigned stage = 1; stage < STAGES; stage++) begin
          stage_q[stage] <= stage_q[stage-1];
        end
      end
    end

    assign pipe_out = stage_q[STAGES-1];
  end

endmodule
