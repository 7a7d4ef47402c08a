module gmb_scheduler_chk
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter int unsigned NUM_CTRLS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic run_en,
    input logic stop_seen,
    input logic start_fire,
    input logic [NUM_MACROS-1:0] lane_start,
    input logic [NUM_MACROS-1:0] run_clear,
    input logic [NUM_MACROS-1:0] pending,
    input logic [NUM_MACROS-1:0] charged,
    input logic [NUM_MACROS-1:0] finished,
    input logic [NUM_MACROS-1:0] return_due,
    input logic pending_any,
    input logic charged_any,
    input logic return_any,
    input logic [NUM_MACROS-1:0] finish_seen,
    input logic [NUM_MACROS-1:0][STAMP_LOW_W-1:0] finish_low,
    input logic [STAMP_LOW_W-1:0] run_cycle_low,
    input logic [STAMP_W-1:0] run_cycle,
    input logic [STAMP_W-STAMP_LOW_W-1:0] cycle_high_next,
    input logic [BUDGET_W-1:0] free,
    input logic [BUDGET_W-1:0] budget,
    input logic [BUDGET_W-1:0] winner_weight,
    input logic [NUM_MACROS-1:0] winner,
    input logic [NUM_MACROS-1:0] concurrent,
    input logic [NUM_CTRLS-1:0] ctrl_left,
    input logic [NUM_CTRLS-1:0] drained,
    input logic [NUM_CTRLS-1:0] ctrl_done,
    input logic active,
    input logic running,
    input logic draining,
    input logic abort_take,
    input logic aborted,
    input logic powerup,
    input logic [NUM_CTRLS-1:0] log_blocked,
    input logic stopped
);

  typedef logic [NUM_MACROS-1:0][NUM_MACROS-1:0] macro_sets_t;

  // macros ahead of each macro in (rank, macro index) order
  function automatic macro_sets_t ahead_sets();
    macro_sets_t ahead = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      for (int unsigned other = 0; other < NUM_MACROS; other++) begin
        ahead[macro][other] = (MACRO_CFG[other].rank < MACRO_CFG[macro].rank) ||
            ((MACRO_CFG[other].rank == MACRO_CFG[macro].rank) && (other < macro));
      end
    end
    return ahead;
  endfunction

  localparam macro_sets_t AHEAD = ahead_sets();

  function automatic logic [BUDGET_W-1:0] charged_weight(int unsigned macro, logic heavy);
    return BUDGET_W'(heavy ? MACRO_CFG[macro].weight_concurrent : MACRO_CFG[macro].weight);
  endfunction

  // the first pending macro in start order and whether its effective weight fits
  logic [NUM_MACROS-1:0] head;
  logic head_fits;

  always_comb begin
    head = '0;
    head_fits = 1'b0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (pending[macro] && ((pending & AHEAD[macro]) == '0)) begin
        head[macro] = 1'b1;
        head_fits   = (charged_weight(macro, concurrent[macro]) <= free) || (free == budget);
      end
    end
  end

  // macros started since the last run_clear
  logic [NUM_MACROS-1:0] started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
    end else begin
      started_q <= (started_q & ~run_clear) | lane_start;
    end
  end

  // effective weight of the macro that starts
  logic [BUDGET_W-1:0] winner_effective;

  always_comb begin
    winner_effective = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (winner[macro]) begin
        winner_effective = (charged_weight(macro, concurrent[macro]) > budget) ? budget :
            charged_weight(macro, concurrent[macro]);
      end
    end
  end

  // run clock stop
  run_en_low_on_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop_seen |-> !run_en);

  // stopped flag: a stop of the run clock, or a full log that holds back fail entries of a
  // run that is not aborted
  logic stop_cause;

  assign stop_cause = (running && stop_seen) ||
      ((running || draining) && !abort_take && !aborted && (|log_blocked));

  stopped_on_cause :
  assert property (@(posedge clk) disable iff (!rst_n) stop_cause |=> stopped);

  stopped_only_on_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !stop_cause |=> !stopped);

  stopped_in_active_run :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> active);

  // registered ORs that the run clock enable reads
  pending_any_equal :
  assert property (@(posedge clk) disable iff (!rst_n) pending_any == (|pending));

  charged_any_equal :
  assert property (@(posedge clk) disable iff (!rst_n) charged_any == (|charged));

  return_any_equal :
  assert property (@(posedge clk) disable iff (!rst_n) return_any == (|return_due));

  // the flag proof of dv/formal rests on these two
  pending_not_charged :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & charged) == '0);

  pending_not_finished :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & finished) == '0);

  // run cycle count
  cycle_high_next_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (run_en && (&run_cycle[STAMP_LOW_W-1:0])) |->
      (cycle_high_next == (run_cycle[STAMP_W-1:STAMP_LOW_W] + 1'b1)));

  // starts
  one_start_per_run_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_start));

  start_only_in_run_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (|lane_start) |-> run_en);

  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    start_once_per_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_start[macro] |-> (!started_q[macro] && pending[macro]));

    // F is rebuilt from four bits, and its weight is due two run cycles after the latest
    // arrival
    finish_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        (finish_seen[macro] && charged[macro] && !finished[macro]) |->
        ((run_cycle_low - finish_low[macro]) <= STAMP_LOW_W'(2 * LINK_STAGES + 1)));
  end

  // a power-up run starts the head of the start order as soon as it fits, and nothing else
  strict_start_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (powerup && start_fire) |-> ((lane_start & ~head) == '0));

  strict_head_starts_when_it_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (powerup && run_en && head_fits && (pending != '0)) |-> start_fire);

  // budget
  free_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> (free <= budget));

  start_fits_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> (winner_weight <= free));

  start_charges_effective_weight :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_fire |-> (winner_weight == winner_effective));

  // the second weight: two-port macros only, never in a power-up run, fixed for the run
  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_concurrent
    concurrent_two_port_only :
    assert property (@(posedge clk) disable iff (!rst_n) concurrent[macro] |-> cfg_two_port(
        MACRO_CFG[macro]
    ));
  end

  powerup_charges_weight :
  assert property (@(posedge clk) disable iff (!rst_n) powerup |-> (concurrent == '0));

  concurrent_fixed_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) (running && $past(
      running
  )) |-> $stable(
      concurrent
  ));

  // results
  for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_ctrl
    done_after_drain :
    assert property (@(posedge clk) disable iff (!rst_n) ($rose(
        ctrl_done[ctrl]
    ) && !aborted) |-> $past(
        !ctrl_left[ctrl] && drained[ctrl]
    ));
  end

  run_ends_after_returns :
  assert property (@(posedge clk) disable iff (!rst_n) ($fell(
      active
  ) && !aborted) |-> $past(
      (pending == '0) && (charged == '0)
  ));

endmodule

bind gmb_scheduler gmb_scheduler_chk #(
    .NUM_MACROS (NUM_MACROS),
    .NUM_CTRLS  (NUM_CTRLS),
    .MACRO_CFG  (MACRO_CFG),
    .LINK_STAGES(LINK_STAGES)
) u_scheduler_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run_en(run_en),
    .stop_seen(stop_seen),
    .start_fire(start_fire),
    .lane_start(sched_wrap_lane_start),
    .run_clear(sched_wrap_run_clear),
    .pending(pending_q),
    .charged(charged_q),
    .finished(finished_q),
    .return_due(return_due),
    .pending_any(pending_any_q),
    .charged_any(charged_any_q),
    .return_any(return_any_q),
    .finish_seen(finish_seen),
    .finish_low(finish_low_seen),
    .run_cycle_low(run_cycle_q[STAMP_LOW_W-1:0]),
    .run_cycle(run_cycle_q),
    .cycle_high_next(cycle_high_next_q),
    .free(free_q),
    .budget(budget_q),
    .winner_weight(winner_weight_s2),
    .winner(winner_s2),
    .concurrent(concurrent_q),
    .ctrl_left(ctrl_left),
    .drained(ctrl_sched_drained),
    .ctrl_done(ctrl_done_q),
    .active(sched_access_status.active),
    .running(state_q == RUN_CYCLE),
    .draining(state_q == RUN_DRAIN),
    .abort_take(abort_take),
    .aborted(aborted_q),
    .powerup(powerup_q),
    .log_blocked(ctrl_sched_log_blocked),
    .stopped(stopped_q)
);
