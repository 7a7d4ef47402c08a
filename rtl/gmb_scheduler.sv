module gmb_scheduler
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter int unsigned NUM_CTRLS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1
) (
    input logic clk,
    input logic rst_n,

    input gmb_run_cmd_t access_sched_cmd,
    input gmb_run_cmd_t powerup_sched_cmd,
    output logic sched_powerup_run,
    input logic online_sched_busy,
    output gmb_run_status_t sched_access_status,

    // only fifo_low, lane_finish, finish_low, lane_fail and bira.done are read
    /* verilator lint_off UNUSEDSIGNAL */
    input gmb_link_up_t [NUM_MACROS-1:0] wrap_sched_link,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NUM_MACROS-1:0] sched_wrap_run_clear,
    output logic sched_wrap_run_en,
    output logic [NUM_MACROS-1:0] sched_wrap_lane_start,
    output logic sched_wrap_run_abort,

    output logic sched_ctrl_run_clear,
    output gmb_algo_e sched_ctrl_algo,
    output gmb_settings_t sched_ctrl_settings,
    output logic sched_ctrl_abort,
    output logic sched_ctrl_log_clear_next,
    input logic [NUM_CTRLS-1:0] ctrl_sched_load_done,
    input logic [NUM_CTRLS-1:0] ctrl_sched_drained,
    input logic [NUM_CTRLS-1:0] ctrl_sched_prog_concurrent,
    input logic [NUM_CTRLS-1:0] ctrl_sched_log_blocked,

    output logic [NUM_CTRLS-1:0] sched_hub_ctrl_done,
    output logic [NUM_CTRLS-1:0] sched_hub_ctrl_pass
);

  localparam int unsigned RETURN_DELAY = 2 * LINK_STAGES + 3;

  // An abort holds the run active and the controllers clearing their slots until every
  // fail word sent before the wrappers saw it has arrived, so that neither an entry nor a
  // credit of the aborted run reaches the next one.
  localparam int unsigned ABORT_WAIT = 2 * LINK_STAGES + 5;
  localparam int unsigned ABORT_WAIT_W = $clog2(ABORT_WAIT + 1);
  localparam int unsigned RETURN_W = 4;
  localparam int unsigned CYCLE_HIGH_W = STAMP_W - RETURN_W;
  localparam int unsigned AGE_READY = 2;

  typedef logic [NUM_MACROS-1:0] macro_vec_t;
  typedef int unsigned macro_order_t[NUM_MACROS];
  typedef logic [NUM_CTRLS-1:0][NUM_MACROS-1:0] ctrl_macros_t;

  // position p holds the macro with the p-th smallest (rank, macro index)
  function automatic macro_order_t start_order();
    macro_order_t order;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      int unsigned position = 0;
      for (int unsigned other = 0; other < NUM_MACROS; other++) begin
        if ((MACRO_CFG[other].rank < MACRO_CFG[macro].rank) ||
            ((MACRO_CFG[other].rank == MACRO_CFG[macro].rank) && (other < macro))) begin
          position++;
        end
      end
      order[position] = macro;
    end
    return order;
  endfunction

  function automatic ctrl_macros_t ctrl_macros();
    ctrl_macros_t macros = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      macros[MACRO_CFG[macro].ctrl][macro] = 1'b1;
    end
    return macros;
  endfunction

  function automatic macro_vec_t two_port_macros();
    macro_vec_t two_port = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      two_port[macro] = cfg_two_port(MACRO_CFG[macro]);
    end
    return two_port;
  endfunction

  function automatic logic [WEIGHT_W-1:0] charged_weight(int unsigned macro, logic concurrent);
    return concurrent ? MACRO_CFG[macro].weight_concurrent : MACRO_CFG[macro].weight;
  endfunction

  // lowest set bit, with a log-depth prefix OR
  function automatic macro_vec_t first_one(macro_vec_t request);
    macro_vec_t below = request;
    for (int unsigned shift = 1; shift < NUM_MACROS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return request & ~macro_vec_t'({below, 1'b0});
  endfunction

  localparam macro_order_t START_ORDER = start_order();
  localparam ctrl_macros_t CTRL_MACROS = ctrl_macros();
  localparam macro_vec_t TWO_PORT = two_port_macros();

  typedef enum logic [2:0] {
    RUN_IDLE  = 3'd0,
    RUN_CLEAR = 3'd1,
    RUN_LOAD  = 3'd2,
    RUN_CYCLE = 3'd3,
    RUN_DRAIN = 3'd4,
    RUN_WAIT  = 3'd5
  } run_state_e;

  run_state_e state_q;
  run_state_e state_d;

  // captured at start
  gmb_algo_e algo_q;
  gmb_settings_t settings_q;
  macro_vec_t sel_q;
  logic [BUDGET_W-1:0] budget_q;
  logic powerup_q;
  macro_vec_t concurrent_q;
  logic aborted_q;

  // run progress
  logic [STAMP_W-1:0] run_cycle_q;
  logic [BUDGET_W-1:0] free_q;
  macro_vec_t pending_q;
  macro_vec_t charged_q;
  macro_vec_t finished_q;
  logic [NUM_MACROS-1:0][RETURN_W-1:0] return_wait_q;
  logic [CYCLE_HIGH_W-1:0] cycle_high_next_q;
  logic pending_any_q;
  logic charged_any_q;
  logic return_any_q;
  macro_vec_t macro_done_q;
  macro_vec_t macro_fail_q;
  logic [NUM_CTRLS-1:0] ctrl_done_q;
  logic [NUM_CTRLS-1:0] ctrl_pass_q;
  logic stopped_q;
  logic abort_q;
  logic [ABORT_WAIT_W-1:0] abort_wait_q;

  // start decision pipeline
  logic [1:0] decision_age_q;
  macro_vec_t fit_s1;
  macro_vec_t winner_s2;
  logic winner_valid_s2;
  logic [BUDGET_W-1:0] winner_weight_s2;

  // weight return pipeline
  logic return_valid_s1;
  logic [WEIGHT_W-1:0] return_weight_s1;

  logic cmd_start;
  logic powerup_start;
  logic run_start;
  logic wait_enter;
  gmb_run_cmd_t start_cmd;
  logic unused_start_cmd;
  logic [NUM_CTRLS-1:0] ctrl_concurrent;
  macro_vec_t concurrent_d;
  logic cmd_abort;
  logic abort_take;
  logic stop_seen;
  macro_vec_t fifo_low_seen;
  macro_vec_t finish_seen;
  logic [NUM_MACROS-1:0][STAMP_LOW_W-1:0] finish_low_seen;
  macro_vec_t fail_seen;
  macro_vec_t verdict_seen;
  macro_vec_t return_due;
  macro_vec_t return_pick;
  macro_vec_t return_soon;
  logic [WEIGHT_W-1:0] return_pick_weight;
  logic [WEIGHT_W-1:0] return_pick_eff;
  logic return_pick_heavy;
  logic return_busy;
  logic decision_current;
  logic decision_ready;
  logic run_over;
  logic run_en;
  logic start_fire;
  logic decision_change;
  macro_vec_t pending_by_rank;
  macro_vec_t fit_by_rank;
  macro_vec_t fit_d;
  macro_vec_t winner_by_rank;
  macro_vec_t winner_d;
  logic [WEIGHT_W-1:0] winner_weight;
  logic [BUDGET_W-1:0] winner_weight_d;
  logic [BUDGET_W-1:0] return_weight_eff;
  logic [NUM_CTRLS-1:0] ctrl_left;
  logic [NUM_CTRLS-1:0] ctrl_failed;
  logic [NUM_CTRLS-1:0] ctrl_verdict;
  logic results_open;
  logic fails_open;
  logic log_stop;

  // link inputs
  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      fifo_low_seen[macro] = wrap_sched_link[macro].fifo_low;
      finish_seen[macro] = wrap_sched_link[macro].lane_finish;
      finish_low_seen[macro] = wrap_sched_link[macro].finish_low;
      fail_seen[macro] = wrap_sched_link[macro].lane_fail;
      verdict_seen[macro] = wrap_sched_link[macro].bira.done;
    end
  end

  assign stop_seen = |fifo_low_seen;
  assign cmd_abort = access_sched_cmd.run_abort;
  assign abort_take = cmd_abort && (state_q != RUN_IDLE);

  // the power-up command wins over a software START in the same cycle
  assign cmd_start = access_sched_cmd.start && !access_sched_cmd.run_abort;
  assign powerup_start = powerup_sched_cmd.start;
  assign run_start = cmd_start || powerup_start;
  assign start_cmd = powerup_start ? powerup_sched_cmd : access_sched_cmd;
  assign unused_start_cmd = ^{start_cmd.start, start_cmd.run_abort};

  // a START while an online window is open clears the results at once, then waits in
  // RUN_WAIT with no macro in test mode until every window has been released
  assign wait_enter = (state_q == RUN_IDLE) && run_start && online_sched_busy;

  // run state
  always_comb begin
    state_d = state_q;
    case (state_q)
      RUN_IDLE: begin
        if (run_start) begin
          state_d = online_sched_busy ? RUN_WAIT : RUN_CLEAR;
        end
      end
      RUN_WAIT: begin
        if (!online_sched_busy) begin
          state_d = RUN_CLEAR;
        end
      end
      RUN_CLEAR: state_d = RUN_LOAD;
      RUN_LOAD: begin
        if (&ctrl_sched_load_done && !online_sched_busy) begin
          state_d = RUN_CYCLE;
        end
      end
      RUN_CYCLE: begin
        if (run_over) begin
          state_d = RUN_DRAIN;
        end
      end
      RUN_DRAIN: begin
        if (&ctrl_done_q && (abort_wait_q == '0)) begin
          state_d = RUN_IDLE;
        end
      end
      default:   state_d = RUN_IDLE;
    endcase
    if (abort_take) begin
      state_d = RUN_DRAIN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RUN_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // abort drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_wait_q <= '0;
    end else if (abort_take) begin
      abort_wait_q <= ABORT_WAIT_W'(ABORT_WAIT);
    end else if (abort_wait_q != '0) begin
      abort_wait_q <= abort_wait_q - 1'b1;
    end
  end

  // Macros charged weight_concurrent: two-port macros of controllers whose program has
  // concurrent reads. The store's flag is a register reduction, ready in the cycle of START.
  always_comb begin
    for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
      ctrl_concurrent[ctrl] = !powerup_start && ((start_cmd.algo == ALGO_MARCH_CM_2P) ||
          ((start_cmd.algo == ALGO_PROG) && ctrl_sched_prog_concurrent[ctrl]));
    end
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      concurrent_d[macro] = TWO_PORT[macro] && ctrl_concurrent[int'(MACRO_CFG[macro].ctrl)];
    end
  end

  // run command capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      algo_q <= ALGO_MARCH_CM;
      settings_q <= '0;
      sel_q <= '0;
      budget_q <= '0;
      powerup_q <= 1'b0;
      concurrent_q <= '0;
    end else if ((state_q == RUN_IDLE) && run_start) begin
      algo_q <= start_cmd.algo;
      settings_q <= start_cmd.settings;
      sel_q <= start_cmd.sel[NUM_MACROS-1:0];
      budget_q <= start_cmd.budget;
      powerup_q <= powerup_start;
      concurrent_q <= concurrent_d;
    end
  end

  // weight returns: a lane's weight comes back RETURN_DELAY run cycles after its finish
  // cycle F. The hub sees lane_finish at most 2 x LINK_STAGES + 1 run cycles after F, so
  // at least two run cycles remain, and return_wait counts them down.
  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      return_due[macro] = charged_q[macro] && finished_q[macro] && (return_wait_q[macro] == '0);
    end
  end

  assign return_pick = first_one(return_due);
  assign return_busy = return_any_q || return_valid_s1;

  // The run clock enable reads registered ORs of the pending, charged and due sets, each
  // formed one cycle ahead with the enable as a late select, so that no 128-input OR lies
  // in front of the enable's fan-out. A lane that finishes is never due in the next cycle,
  // because at least one run cycle of its wait remains.
  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      return_soon[macro] = charged_q[macro] && finished_q[macro] &&
          (return_wait_q[macro] == RETURN_W'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_any_q <= 1'b0;
      charged_any_q <= 1'b0;
      return_any_q  <= 1'b0;
    end else if (cmd_abort) begin
      pending_any_q <= 1'b0;
      charged_any_q <= 1'b0;
      return_any_q  <= 1'b0;
    end else if (state_q == RUN_CLEAR) begin
      pending_any_q <= |sel_q;
      charged_any_q <= 1'b0;
      return_any_q  <= 1'b0;
    end else if (state_q == RUN_CYCLE) begin
      if (start_fire) begin
        pending_any_q <= |(pending_q & ~winner_s2);
      end
      charged_any_q <= start_fire || (|(charged_q & ~return_pick));
      return_any_q  <= run_en ? (|return_soon) : (|(return_due & ~return_pick));
    end
  end

  always_comb begin
    return_pick_weight = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      return_pick_weight = return_pick_weight |
          (return_pick[macro] ? charged_weight(macro, concurrent_q[macro]) : '0);
    end
  end

  // The effective weight is taken before the register, off the path into the free budget.
  // Each macro's weight is compared with the budget beside the pick, not after it.
  always_comb begin
    return_pick_heavy = 1'b0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      return_pick_heavy = return_pick_heavy || (
          return_pick[macro] && (BUDGET_W'(charged_weight(macro, concurrent_q[macro])) > budget_q));
    end
  end

  assign return_pick_eff = return_pick_heavy ? WEIGHT_W'(budget_q) : return_pick_weight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_s1  <= 1'b0;
      return_weight_s1 <= '0;
    end else begin
      return_valid_s1  <= |return_due;
      return_weight_s1 <= return_pick_eff;
    end
  end

  assign return_weight_eff = BUDGET_W'(return_weight_s1);

  // run clock enable
  assign decision_current = (decision_age_q == AGE_READY[1:0]);
  assign decision_ready = decision_current || !pending_any_q;
  assign run_over = !pending_any_q && !charged_any_q && !return_valid_s1;
  assign run_en = (state_q == RUN_CYCLE) && !cmd_abort && !stop_seen && !return_busy &&
      decision_ready && !run_over && !online_sched_busy;
  assign start_fire = run_en && decision_current && winner_valid_s2;

  // start decision, stage 1: pending macros in rank order whose effective weight fits.
  // min(weight, budget) fits the free budget when the weight fits or nothing is charged.
  always_comb begin
    for (int unsigned position = 0; position < NUM_MACROS; position++) begin
      pending_by_rank[position] = pending_q[START_ORDER[position]];
      fit_by_rank[position] = pending_by_rank[position] &&
          ((BUDGET_W'(charged_weight(START_ORDER[position], concurrent_q[START_ORDER[position]])) <=
            free_q) || (free_q == budget_q));
    end
  end

  // a power-up run offers only the first pending macro, which then starts or blocks
  assign fit_d = powerup_q ? (fit_by_rank & first_one(pending_by_rank)) : fit_by_rank;

  // stage 2: the first fit in rank order
  assign winner_by_rank = first_one(fit_s1);

  always_comb begin
    winner_d = '0;
    winner_weight = '0;
    for (int unsigned position = 0; position < NUM_MACROS; position++) begin
      winner_d[START_ORDER[position]] = winner_by_rank[position];
      winner_weight = winner_weight |
          (winner_by_rank[position] ?
           charged_weight(START_ORDER[position], concurrent_q[START_ORDER[position]]) : '0);
    end
  end

  assign winner_weight_d = (BUDGET_W'(winner_weight) > budget_q) ?
      budget_q : BUDGET_W'(winner_weight);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_s1 <= '0;
      winner_s2 <= '0;
      winner_valid_s2 <= 1'b0;
      winner_weight_s2 <= '0;
    end else begin
      fit_s1 <= fit_d;
      winner_s2 <= winner_d;
      winner_valid_s2 <= |fit_s1;
      winner_weight_s2 <= winner_weight_d;
    end
  end

  // the decision is current AGE_READY clk after the last change of pending or free
  assign decision_change = start_fire || return_valid_s1 || (state_q == RUN_CLEAR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_age_q <= '0;
    end else if (decision_change) begin
      decision_age_q <= '0;
    end else if (decision_age_q != AGE_READY[1:0]) begin
      decision_age_q <= decision_age_q + 2'd1;
    end
  end

  // budget and lane bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '0;
      pending_q <= '0;
      charged_q <= '0;
      finished_q <= '0;
      return_wait_q <= '0;
      macro_done_q <= '0;
    end else if (cmd_abort) begin
      pending_q  <= '0;
      charged_q  <= '0;
      finished_q <= '0;
    end else if (wait_enter) begin
      macro_done_q <= '0;
    end else if (state_q == RUN_CLEAR) begin
      free_q <= budget_q;
      pending_q <= sel_q;
      charged_q <= '0;
      finished_q <= '0;
      macro_done_q <= '0;
    end else if (state_q == RUN_CYCLE) begin
      if (start_fire) begin
        free_q <= free_q - winner_weight_s2;
      end else if (return_valid_s1) begin
        free_q <= free_q + return_weight_eff;
      end
      for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
        if (start_fire && winner_s2[macro]) begin
          pending_q[macro] <= 1'b0;
          charged_q[macro] <= 1'b1;
        end
        if (return_pick[macro]) begin
          charged_q[macro] <= 1'b0;
          macro_done_q[macro] <= 1'b1;
        end
        if (charged_q[macro] && !finished_q[macro] && finish_seen[macro]) begin
          finished_q[macro] <= 1'b1;
          return_wait_q[macro] <= RETURN_W'(RETURN_DELAY) - RETURN_W'(run_en) -
              (run_cycle_q[RETURN_W-1:0] - finish_low_seen[macro]);
        end else if (run_en && (return_wait_q[macro] != '0)) begin
          return_wait_q[macro] <= return_wait_q[macro] - 1'b1;
        end
      end
    end
  end

  // Run cycle count. Only the low bits count with the run clock enable. The high bits
  // take an increment registered one cycle before, which holds because they change at
  // most once in 2 ** RETURN_W run cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycle_q <= '0;
      cycle_high_next_q <= '0;
    end else begin
      cycle_high_next_q <= run_cycle_q[STAMP_W-1:RETURN_W] + 1'b1;
      if (state_q == RUN_CLEAR) begin
        run_cycle_q <= '0;
      end else if (run_en) begin
        run_cycle_q[RETURN_W-1:0] <= run_cycle_q[RETURN_W-1:0] + 1'b1;
        if (&run_cycle_q[RETURN_W-1:0]) begin
          run_cycle_q[STAMP_W-1:RETURN_W] <= cycle_high_next_q;
        end
      end
    end
  end

  // results; lane_fail is read only from the first run cycle on, because the value of
  // the last run can still be on the up link while the load words go out
  assign results_open = (state_q == RUN_CYCLE) || (state_q == RUN_DRAIN) || (state_q == RUN_LOAD);
  assign fails_open   = (state_q == RUN_CYCLE) || (state_q == RUN_DRAIN);

  always_comb begin
    for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
      ctrl_left[ctrl] = |((pending_q | charged_q) & CTRL_MACROS[ctrl]);
      ctrl_failed[ctrl] = |(macro_fail_q & CTRL_MACROS[ctrl]);
      ctrl_verdict[ctrl] = &(verdict_seen | ~(sel_q & CTRL_MACROS[ctrl]));
    end
  end

  // A full log that holds back fail entries of the run also reads as stopped, in the drain
  // as well, where no lane fifo fills behind it. An abort drops those entries.
  assign log_stop = fails_open && !abort_take && !aborted_q && (|ctrl_sched_log_blocked);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      macro_fail_q <= '0;
      ctrl_done_q <= '0;
      ctrl_pass_q <= '0;
      aborted_q <= 1'b0;
      stopped_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      stopped_q <= ((state_q == RUN_CYCLE) && stop_seen) || log_stop;
      abort_q   <= abort_take;
      if ((state_q == RUN_CLEAR) || wait_enter) begin
        macro_fail_q <= '0;
        ctrl_done_q <= '0;
        ctrl_pass_q <= '0;
        aborted_q <= 1'b0;
      end else if (abort_take) begin
        aborted_q   <= 1'b1;
        ctrl_done_q <= '1;
        for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
          if (!ctrl_done_q[ctrl]) begin
            ctrl_pass_q[ctrl] <= !(|(sel_q & CTRL_MACROS[ctrl]));
          end
        end
      end else if (results_open && !aborted_q) begin
        if (fails_open) begin
          macro_fail_q <= macro_fail_q | (fail_seen & sel_q);
        end
        // The log's drained flag is a small AND of its own flops and is read here without
        // a register, so that ctrl_done rises in the cycle after the last log write.
        for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
          if (!ctrl_done_q[ctrl] && !ctrl_left[ctrl] && ctrl_sched_drained[ctrl] &&
              ctrl_verdict[ctrl]) begin
            ctrl_done_q[ctrl] <= 1'b1;
            ctrl_pass_q[ctrl] <= !ctrl_failed[ctrl];
          end
        end
      end
    end
  end

  // wrapper and controller commands
  assign sched_wrap_run_clear = (state_q == RUN_CLEAR) ? sel_q : '0;
  assign sched_wrap_run_en = run_en;
  assign sched_wrap_lane_start = start_fire ? winner_s2 : '0;
  assign sched_wrap_run_abort = abort_q;

  assign sched_ctrl_run_clear = (state_q == RUN_CLEAR);
  assign sched_ctrl_algo = algo_q;
  assign sched_ctrl_settings = settings_q;
  assign sched_ctrl_abort = abort_q || (abort_wait_q != '0);

  // The log clear (run clear or abort) one cycle ahead. Each fail slot and merge group
  // registers its own copy of it, because the clear reaches every key flop of a controller.
  assign sched_ctrl_log_clear_next = (state_d == RUN_CLEAR) || abort_take ||
      (abort_wait_q > ABORT_WAIT_W'(1));

  assign sched_powerup_run = powerup_q && (state_q != RUN_IDLE);
  assign sched_hub_ctrl_done = ctrl_done_q;
  assign sched_hub_ctrl_pass = ctrl_pass_q;

  // run status
  always_comb begin
    sched_access_status = '0;
    sched_access_status.active = (state_q != RUN_IDLE);
    sched_access_status.stopped = stopped_q;
    sched_access_status.aborted = aborted_q;
    sched_access_status.cycles = run_cycle_q;
    sched_access_status.ctrl_busy[NUM_CTRLS-1:0] = (state_q != RUN_IDLE) ? ~ctrl_done_q : '0;
    sched_access_status.ctrl_done[NUM_CTRLS-1:0] = ctrl_done_q;
    sched_access_status.ctrl_pass[NUM_CTRLS-1:0] = ctrl_pass_q;
    sched_access_status.macro_done[NUM_MACROS-1:0] = macro_done_q;
    sched_access_status.macro_fail[NUM_MACROS-1:0] = macro_fail_q;
  end

endmodule
