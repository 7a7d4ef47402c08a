module gmb_powerup
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter int unsigned NUM_CTRLS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = 16'hFFFF
) (
    input logic clk,
    input logic rst_n,
    // the fuse controller samples the same synchronized resets as data
    // verilator lint_off SYNCASYNCNET
    input logic [NUM_CTRLS-1:0] func_rst_n,
    // verilator lint_on SYNCASYNCNET

    input gmb_fuse_status_t fuse_powerup_status,
    input logic [NUM_MACROS-1:0] wrap_powerup_loaded,
    input gmb_run_status_t sched_powerup_status,
    input logic sched_powerup_run,
    output gmb_run_cmd_t powerup_sched_cmd,
    output logic [NUM_MACROS-1:0] powerup_wrap_release,
    output logic powerup_access_due,
    output logic [NUM_CTRLS-1:0] powerup_hub_due,
    output gmb_safety_status_t powerup_hub_status
);

  // the loaded flags of a controller that left functional reset reach the hub over the
  // up link, so a run waits this long before it trusts them
  localparam int unsigned SETTLE = 2 * LINK_STAGES + 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  typedef logic [NUM_CTRLS-1:0][NUM_MACROS-1:0] ctrl_macros_t;

  function automatic ctrl_macros_t ctrl_macros(bit powerup_only);
    ctrl_macros_t macros = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (!powerup_only || MACRO_CFG[macro].powerup) begin
        macros[MACRO_CFG[macro].ctrl][macro] = 1'b1;
      end
    end
    return macros;
  endfunction

  localparam ctrl_macros_t CTRL_MACROS = ctrl_macros(1'b0);
  localparam ctrl_macros_t CTRL_POWERUP = ctrl_macros(1'b1);

  typedef enum logic [1:0] {
    PU_IDLE  = 2'd0,
    PU_ISSUE = 2'd1,
    PU_CHECK = 2'd2,
    PU_RUN   = 2'd3
  } powerup_state_e;

  powerup_state_e state_q;
  powerup_state_e state_d;
  logic [NUM_CTRLS-1:0] run_ctrl_q;
  logic [NUM_MACROS-1:0] run_sel_q;
  logic [NUM_MACROS-1:0] released_q;
  logic [NUM_MACROS-1:0] release_d;
  logic [NUM_CTRLS-1:0] done_q;
  logic [NUM_CTRLS-1:0] pass_q;

  logic [NUM_CTRLS-1:0] due;
  logic [NUM_CTRLS-1:0] rearm;
  logic [NUM_CTRLS-1:0] func_up;
  logic [NUM_CTRLS-1:0] settled;
  logic [NUM_CTRLS-1:0] ctrl_loaded;
  logic [NUM_CTRLS-1:0] ready;
  logic [NUM_CTRLS-1:0] due_clear;
  logic [NUM_MACROS-1:0] ready_sel;
  logic launch;
  logic accepted;
  logic run_end;
  logic unused_status;

  // due flags, set by the functional reset itself and never by rst_n
  for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_ctrl
    if (CTRL_POWERUP[ctrl] != '0) begin : g_due
      logic due_q;
      logic rearm_q;
      logic func_up_q;
      logic [SETTLE_W-1:0] settle_q;

      // rearm_q marks a functional reset since the last launch, which keeps the
      // controller due and its macros held through the end of that run
      always_ff @(posedge clk or negedge func_rst_n[ctrl]) begin
        if (!func_rst_n[ctrl]) begin
          due_q <= 1'b1;
          rearm_q <= 1'b1;
          func_up_q <= 1'b0;
          settle_q <= SETTLE_W'(SETTLE);
        end else begin
          func_up_q <= 1'b1;
          if (settle_q != '0) begin
            settle_q <= settle_q - 1'b1;
          end
          if (due_clear[ctrl]) begin
            due_q <= 1'b0;
          end
          if (launch && ready[ctrl]) begin
            rearm_q <= 1'b0;
          end
        end
      end

      assign due[ctrl] = due_q;
      assign rearm[ctrl] = rearm_q;
      assign func_up[ctrl] = func_up_q;
      assign settled[ctrl] = (settle_q == '0);
    end else begin : g_no_due
      assign due[ctrl] = 1'b0;
      assign rearm[ctrl] = 1'b0;
      assign func_up[ctrl] = 1'b1;
      assign settled[ctrl] = 1'b1;
    end

    assign ctrl_loaded[ctrl] = &(wrap_powerup_loaded | ~CTRL_MACROS[ctrl]);
  end

  // launch
  assign ready = due & settled & ctrl_loaded;
  assign launch = (state_q == PU_IDLE) && (ready != '0) && !sched_powerup_status.active &&
      !fuse_powerup_status.busy;
  assign accepted = (state_q == PU_CHECK) && sched_powerup_run;
  assign run_end = (state_q == PU_RUN) && !sched_powerup_run;

  always_comb begin
    ready_sel = '0;
    for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
      if (ready[ctrl]) begin
        ready_sel = ready_sel | CTRL_POWERUP[ctrl];
      end
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PU_IDLE: begin
        if (launch) begin
          state_d = PU_ISSUE;
        end
      end
      PU_ISSUE: state_d = PU_CHECK;
      PU_CHECK: state_d = sched_powerup_run ? PU_RUN : PU_IDLE;
      PU_RUN: begin
        if (!sched_powerup_run) begin
          state_d = PU_IDLE;
        end
      end
      default:  state_d = PU_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PU_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_ctrl_q <= '0;
      run_sel_q  <= '0;
    end else if (launch) begin
      run_ctrl_q <= ready;
      run_sel_q  <= ready_sel;
    end
  end

  // a controller that was reset again during the run keeps its flag for the next run
  assign due_clear = run_end ? (run_ctrl_q & ~rearm) : '0;

  // releases: each held macro once, when its weight is back or the run is cut short
  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      release_d[macro] = (state_q == PU_RUN) && run_sel_q[macro] && !released_q[macro] &&
          !rearm[int'(MACRO_CFG[macro].ctrl)] && (sched_powerup_status.macro_done[macro] ||
          sched_powerup_status.aborted || !sched_powerup_run);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= '0;
      powerup_wrap_release <= '0;
    end else begin
      released_q <= (state_q == PU_ISSUE) ? '0 : (released_q | release_d);
      powerup_wrap_release <= release_d;
    end
  end

  // results of the last power-up run of each controller
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      pass_q <= '0;
    end else if (accepted) begin
      done_q <= done_q & ~run_ctrl_q;
      pass_q <= pass_q & ~run_ctrl_q;
    end else if (state_q == PU_RUN) begin
      for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
        if (run_ctrl_q[ctrl] && sched_powerup_status.ctrl_done[ctrl]) begin
          done_q[ctrl] <= 1'b1;
          pass_q[ctrl] <= sched_powerup_status.ctrl_pass[ctrl];
        end
      end
    end
  end

  // outputs
  assign powerup_sched_cmd = '{
          start: (state_q == PU_ISSUE),
          run_abort: 1'b0,
          algo: ALGO_MARCH_CM,
          settings: '{
              ecc: ECC_RAW,
              row_last: '1,
              row_first: '0,
              walk_passes: '0,
              either_down: 1'b0,
              col_fast: 1'b0,
              bg: BG_SOLID
          },
          sel: MACRO_MAX'(run_sel_q),
          budget: BUDGET_RESET
      };

  assign powerup_access_due = |(due & func_up);
  assign powerup_hub_due = due;
  assign powerup_hub_status = '{
          safety_error: '0,
          powerup_done: CTRL_MAX'(done_q),
          powerup_pass: CTRL_MAX'(pass_q),
          powerup_active: sched_powerup_run
      };

  assign unused_status = ^{
      sched_powerup_status.stopped,
      sched_powerup_status.cycles,
      sched_powerup_status.ctrl_busy,
      sched_powerup_status.macro_done,
      sched_powerup_status.macro_fail,
      fuse_powerup_status.loaded,
      fuse_powerup_status.marker,
      fuse_powerup_status.parity_err,
      fuse_powerup_status.conflict,
      fuse_powerup_status.verify_err,
      fuse_powerup_status.programmed,
      fuse_powerup_status.conflicts,
      fuse_powerup_status.mismatches,
      fuse_powerup_status.parity_errors
  };

  // controllers without a power-up macro keep no due flag
  logic unused_ctrl;

  assign unused_ctrl = ^{func_rst_n, due_clear};

endmodule
