module gmb_regs_rsp_model (
    input  logic clk,
    input  logic rst_n,
    input  logic accept,
    output logic rsp_valid
);

  logic execute_q;

  // response in the second cycle after the accept, cleared by the block's own reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      execute_q <= 1'b0;
      rsp_valid <= 1'b0;
    end else begin
      execute_q <= accept;
      rsp_valid <= execute_q;
    end
  end

endmodule
