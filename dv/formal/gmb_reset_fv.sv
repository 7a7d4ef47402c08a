module gmb_reset_fv #(
    parameter int unsigned RESETS = 1,
    parameter bit FREE = 1'b0
) (
    input logic clk,
    input logic [RESETS-1:0] rst_n,
    output logic init
);

  // first cycle of the proof, from the initial value
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign init = init_q;

  // every reset asserted in the first cycle, then released for good, or free with FREE set
  always_comb begin
    if (init_q) assume (rst_n == '0);
    if (!FREE && !init_q) assume (rst_n == '1);
  end

endmodule
