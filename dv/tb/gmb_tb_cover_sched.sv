module gmb_tb_cover_sched
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0
) (
    input logic clk,
    input logic rst_n,
    input logic stop_seen,
    input logic run_en,
    input logic start_fire,
    input logic decision_current,
    input logic pending,
    input logic winner_valid,
    input logic [NUM_MACROS-1:0] winner,
    input logic [BUDGET_W-1:0] budget
);

  timeunit 1ps; timeprecision 1ps;

  import gmb_tb_cover_pkg::*;

  budget_outcome_e outcome;
  logic [BUDGET_W-1:0] weight;

  covergroup budget_cg;
    cp_outcome: coverpoint outcome {
      bins fits = {BUDGET_FITS}; bins waits = {BUDGET_WAITS}; bins over = {BUDGET_OVER};
    }
  endgroup

  budget_cg budget_outcome = new();

  always @(posedge clk) begin
    log_stop <= rst_n && stop_seen;
    weight = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (winner[macro]) weight = weight | BUDGET_W'(MACRO_CFG[macro].weight);
    end
    if (rst_n && start_fire) begin
      outcome = (weight > budget) ? BUDGET_OVER : BUDGET_FITS;
      budget_outcome.sample();
    end else if (rst_n && run_en && decision_current && pending && !winner_valid) begin
      outcome = BUDGET_WAITS;
      budget_outcome.sample();
    end
  end

endmodule
