module gmb_bira
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    input logic rst_n,

    input logic wrap_bira_run_en,
    input logic wrap_bira_run_clear,
    input logic wrap_bira_abort,
    input logic wrap_bira_finish,

    input logic lane_bira_fail_valid,
    input gmb_fail_t lane_bira_fail,

    input  gmb_repair_t seg_bira_in_use,
    output gmb_bira_t   bira_wrap_result
);

  logic done_q;
  logic fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      fail_q <= 1'b0;
    end else if (wrap_bira_run_clear || wrap_bira_abort) begin
      done_q <= 1'b0;
      fail_q <= 1'b0;
    end else begin
      if (wrap_bira_finish) begin
        done_q <= 1'b1;
      end
      if (lane_bira_fail_valid && wrap_bira_run_en) begin
        fail_q <= 1'b1;
      end
    end
  end

  always_comb begin
    bira_wrap_result = '0;
    bira_wrap_result.done = done_q;
    bira_wrap_result.repairable = done_q && !fail_q;
    bira_wrap_result.alloc = seg_bira_in_use;
  end

endmodule
