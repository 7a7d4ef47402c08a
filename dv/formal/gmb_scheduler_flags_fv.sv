module gmb_scheduler_flags_fv
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS  = 3,
    parameter int unsigned NUM_CTRLS   = 2,
    parameter int unsigned LINK_STAGES = 1
) (
    input logic clk,
    input logic rst_n,
    input gmb_run_cmd_t access_cmd,
    input gmb_run_cmd_t powerup_cmd,
    input logic online_busy,
    input gmb_link_up_t [NUM_MACROS-1:0] link,
    input logic [NUM_CTRLS-1:0] load_done,
    input logic [NUM_CTRLS-1:0] drained,
    input logic [NUM_CTRLS-1:0] prog_concurrent,
    input logic [NUM_CTRLS-1:0] log_blocked
);

  typedef gmb_macro_cfg_t [NUM_MACROS-1:0] macro_table_t;

  // weights 2, 1, 3, 1 in turn, ranks rotated by one, controllers in turn, every third
  // macro two-port with a second weight one above its first
  function automatic macro_table_t make_table();
    macro_table_t table_cfg;
    table_cfg = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      table_cfg[macro].ctrl = CTRL_IDX_W'(macro % NUM_CTRLS);
      table_cfg[macro].depth = DEPTH_W'(64);
      table_cfg[macro].width = WIDTH_W'(8);
      table_cfg[macro].read_latency = RL_W'(1);
      table_cfg[macro].weight = WEIGHT_W'((macro % 4 == 0) ? 2 : (macro % 4 == 2) ? 3 : 1);
      table_cfg[macro].ports = PORTS_W'((macro % 3 == 1) ? 2 : 1);
      table_cfg[macro].weight_concurrent = table_cfg[macro].weight +
          WEIGHT_W'((macro % 3 == 1) ? 1 : 0);
      table_cfg[macro].rank = RANK_W'((macro + 1) % NUM_MACROS);
    end
    return table_cfg;
  endfunction

  localparam macro_table_t MACRO_CFG = make_table();
  localparam int unsigned FINISH_LAG = 2 * LINK_STAGES + 1;
  localparam int unsigned AGE_W = $clog2(FINISH_LAG + 2);

  logic sched_powerup_run;
  gmb_run_status_t status;
  logic [NUM_MACROS-1:0] wrap_run_clear;
  logic run_en;
  logic [NUM_MACROS-1:0] lane_start;
  logic wrap_run_abort;
  logic ctrl_run_clear;
  gmb_algo_e ctrl_algo;
  gmb_settings_t ctrl_settings;
  logic ctrl_abort;
  logic ctrl_log_clear_next;
  logic [NUM_CTRLS-1:0] ctrl_done;
  logic [NUM_CTRLS-1:0] ctrl_pass;

  gmb_scheduler #(
      .NUM_MACROS (NUM_MACROS),
      .NUM_CTRLS  (NUM_CTRLS),
      .MACRO_CFG  (MACRO_CFG),
      .LINK_STAGES(LINK_STAGES)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .access_sched_cmd(access_cmd),
      .powerup_sched_cmd(powerup_cmd),
      .sched_powerup_run(sched_powerup_run),
      .online_sched_busy(online_busy),
      .sched_access_status(status),
      .wrap_sched_link(link),
      .sched_wrap_run_clear(wrap_run_clear),
      .sched_wrap_run_en(run_en),
      .sched_wrap_lane_start(lane_start),
      .sched_wrap_run_abort(wrap_run_abort),
      .sched_ctrl_run_clear(ctrl_run_clear),
      .sched_ctrl_algo(ctrl_algo),
      .sched_ctrl_settings(ctrl_settings),
      .sched_ctrl_abort(ctrl_abort),
      .sched_ctrl_log_clear_next(ctrl_log_clear_next),
      .ctrl_sched_load_done(load_done),
      .ctrl_sched_drained(drained),
      .ctrl_sched_prog_concurrent(prog_concurrent),
      .ctrl_sched_log_blocked(log_blocked),
      .sched_hub_ctrl_done(ctrl_done),
      .sched_hub_ctrl_pass(ctrl_pass)
  );

  gmb_reset_fv u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init ()
  );

  // low bits of the run cycle count, entry k from k clk cycles ago
  logic [FINISH_LAG:1][STAMP_LOW_W-1:0] cycles_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_low_q <= '0;
    end else begin
      cycles_low_q[1] <= status.cycles[STAMP_LOW_W-1:0];
      for (int unsigned lag = 2; lag <= FINISH_LAG; lag++) begin
        cycles_low_q[lag] <= cycles_low_q[lag-1];
      end
    end
  end

  // clk cycles since each lane started in this run, 0 before its start
  logic [NUM_MACROS-1:0][AGE_W-1:0] start_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_age_q <= '0;
    end else begin
      for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
        if (ctrl_run_clear) begin
          start_age_q[macro] <= '0;
        end else if (lane_start[macro]) begin
          start_age_q[macro] <= AGE_W'(1);
        end else if ((start_age_q[macro] != '0) && (start_age_q[macro] <= AGE_W'(FINISH_LAG))) begin
          start_age_q[macro] <= start_age_q[macro] + 1'b1;
        end
      end
    end
  end

  // A finish carries the run cycle count that the scheduler had 2L + 1 clk cycles before
  // it arrives (L down, the wrapper's down stage, L up). Any lag from 1 to 2L + 1 is
  // allowed, as long as that count is from after the lane's start.
  logic [NUM_MACROS-1:0] finish_timed;

  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      finish_timed[macro] = 1'b0;
      for (int unsigned lag = 1; lag <= FINISH_LAG; lag++) begin
        if ((start_age_q[macro] > AGE_W'(lag)) && (link[macro].finish_low == cycles_low_q[lag])) begin
          finish_timed[macro] = 1'b1;
        end
      end
    end
  end

  // every other input is free: commands and aborts of both ports, budget, selection,
  // online window, fifo_low, fails, verdicts, loads, drains and full logs
  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (link[macro].lane_finish) assume (finish_timed[macro]);
    end
  end

  // properties
  logic [NUM_MACROS-1:0] finish_taken;
  logic [NUM_MACROS-1:0][STAMP_LOW_W-1:0] finish_lag;

  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      finish_taken[macro] = link[macro].lane_finish && u_sched.charged_q[macro] &&
          !u_sched.finished_q[macro];
      finish_lag[macro] = u_sched.run_cycle_q[STAMP_LOW_W-1:0] - link[macro].finish_low;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_sched.pending_any_q == (|u_sched.pending_q));
      assert (u_sched.charged_any_q == (|u_sched.charged_q));
      assert (u_sched.return_any_q == (|u_sched.return_due));
      for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
        if (finish_taken[macro]) assert (finish_lag[macro] <= STAMP_LOW_W'(FINISH_LAG));
      end
    end
  end

  // a start takes the smaller of the charged weight and the budget off the free budget
  logic [BUDGET_W-1:0] winner_charged;

  always_comb begin
    winner_charged = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (u_sched.winner_s2[macro]) begin
        winner_charged = BUDGET_W'(u_sched.concurrent_q[macro] ?
            MACRO_CFG[macro].weight_concurrent : MACRO_CFG[macro].weight);
      end
    end
  end

  // the second weight only on two-port macros, never in a power-up run
  always_comb begin
    if (rst_n) begin
      if (u_sched.start_fire) begin
        assert (u_sched.winner_weight_s2 ==
            ((winner_charged > u_sched.budget_q) ? u_sched.budget_q : winner_charged));
      end
      for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
        if (MACRO_CFG[macro].ports != PORTS_W'(2)) assert (!u_sched.concurrent_q[macro]);
      end
      if (u_sched.powerup_q) assert (u_sched.concurrent_q == '0);
    end
  end

  // induction helpers: a pending lane is neither charged nor finished
  always_comb begin
    if (rst_n) begin
      assert ((u_sched.pending_q & u_sched.charged_q) == '0);
      assert ((u_sched.pending_q & u_sched.finished_q) == '0);
    end
  end

  // STOPPED reads a stop of the run clock enable, or a full log that holds back entries
  // of a run that is neither over nor aborted, in the next cycle
  localparam logic [2:0] STATE_RUN_CYCLE = 3'd3;
  localparam logic [2:0] STATE_RUN_DRAIN = 3'd4;

  logic stop_cause;
  logic stop_cause_q;

  always_comb begin
    stop_cause = 1'b0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (link[macro].fifo_low && (u_sched.state_q == STATE_RUN_CYCLE)) stop_cause = 1'b1;
    end
    if ((log_blocked != '0) && !access_cmd.run_abort && !status.aborted &&
        ((u_sched.state_q == STATE_RUN_CYCLE) || (u_sched.state_q == STATE_RUN_DRAIN))) begin
      stop_cause = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_cause_q <= 1'b0;
    end else begin
      stop_cause_q <= stop_cause;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (status.stopped == stop_cause_q);
    end
  end

  // reachable states
  logic run_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_en_q <= 1'b0;
    end else begin
      run_en_q <= run_en;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
        cover (finish_taken[macro] && run_en && finish_lag[macro] == STAMP_LOW_W'(FINISH_LAG));
      end
      cover (u_sched.return_any_q && run_en_q);
      cover ((u_sched.charged_q & (u_sched.charged_q - 1'b1)) != '0);
      cover ((u_sched.charged_q & u_sched.concurrent_q) != '0);
      cover ((&ctrl_done) && (&status.macro_done[NUM_MACROS-1:0]) && !status.aborted);
      cover (status.stopped && (u_sched.state_q == STATE_RUN_DRAIN));
    end
  end

endmodule
