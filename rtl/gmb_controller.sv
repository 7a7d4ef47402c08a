module gmb_controller
  import gmb_pkg::*;
#(
    parameter int unsigned CTRL_INDEX = 0,
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LOG_DEPTH = 64,
    parameter int unsigned LINK_STAGES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic sched_ctrl_run_clear,
    input gmb_algo_e sched_ctrl_algo,
    input gmb_settings_t sched_ctrl_settings,
    input logic sched_ctrl_abort,
    input logic sched_ctrl_log_clear_next,
    output logic ctrl_sched_load_done,
    output logic ctrl_wrap_load_valid,
    output logic [LOAD_IDX_W-1:0] ctrl_wrap_load_index,
    output logic [LOAD_DATA_W-1:0] ctrl_wrap_load_data,
    output logic [NUM_MACROS-1:0] ctrl_wrap_fail_credit,
    output logic [NUM_MACROS-1:0] ctrl_wrap_pool_grant,
    output logic [NUM_MACROS-1:0] ctrl_wrap_pool_wait,
    // every macro's word arrives here, but only the fail path fields of this
    // controller's own macros are read
    /* verilator lint_off UNUSEDSIGNAL */
    input gmb_link_up_t [NUM_MACROS-1:0] wrap_ctrl_link,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ctrl_sched_drained,
    output logic ctrl_sched_log_blocked,
    input gmb_prog_wr_t access_ctrl_prog_wr,
    input logic [PROG_IDX_W-1:0] access_ctrl_prog_sel_index,
    output logic [PROG_WORD_W-1:0] ctrl_access_prog_rdata,
    output logic ctrl_sched_prog_concurrent,
    input logic access_ctrl_log_pop,
    output gmb_log_head_t ctrl_access_log_head,
    output logic ctrl_hub_log_write,
    output gmb_log_t ctrl_hub_log_entry
);

  typedef logic [LANES_PER_CTRL-1:0][MACRO_IDX_W-1:0] lane_macro_t;

  // lanes take this controller's macros in macro index order, so lane order is macro order
  function automatic int unsigned own_macro_count();
    int unsigned count = 0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (int'(MACRO_CFG[macro].ctrl) == int'(CTRL_INDEX)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic lane_macro_t own_lane_macro();
    lane_macro_t lane_macro = '0;
    int unsigned lane = 0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if ((int'(MACRO_CFG[macro].ctrl) == int'(CTRL_INDEX)) && (lane < LANES_PER_CTRL)) begin
        lane_macro[lane] = MACRO_IDX_W'(macro);
        lane++;
      end
    end
    return lane_macro;
  endfunction

  function automatic logic [LANES_PER_CTRL-1:0] own_lane_used();
    logic [LANES_PER_CTRL-1:0] used = '0;
    for (int unsigned lane = 0; lane < LANES_PER_CTRL; lane++) begin
      used[lane] = (lane < own_macro_count());
    end
    return used;
  endfunction

  function automatic int unsigned macro_lane(int unsigned macro);
    int unsigned lane = 0;
    for (int unsigned other = 0; other < macro; other++) begin
      if (int'(MACRO_CFG[other].ctrl) == int'(CTRL_INDEX)) begin
        lane++;
      end
    end
    return lane;
  endfunction

  localparam int unsigned LANE_COUNT = own_macro_count();
  localparam lane_macro_t LANE_MACRO = own_lane_macro();
  localparam logic [LANES_PER_CTRL-1:0] LANE_USED = own_lane_used();
  localparam logic [LOAD_IDX_W-1:0] LOAD_IDX_LAST = LOAD_IDX_RANGE;

  if (LANE_COUNT > LANES_PER_CTRL) begin : g_too_many_macros
    $error(
        "controller %0d serves %0d macros, more than %0d", CTRL_INDEX, LANE_COUNT, LANES_PER_CTRL
    );
  end

  gmb_prog_t store_ctrl_prog;
  gmb_prog_t ctrl_load_prog;
  logic ctrl_load_send;
  logic [LOAD_IDX_W-1:0] ctrl_load_send_index;
  logic [LOAD_DATA_W-1:0] ctrl_load_send_data;
  gmb_load_settings_t ctrl_load_settings;
  gmb_load_range_t ctrl_load_range;
  logic ctrl_load_active_q;
  logic [LOAD_IDX_W-1:0] ctrl_load_index_q;
  logic ctrl_load_valid_q;
  logic [LOAD_IDX_W-1:0] ctrl_load_out_index_q;
  logic [LOAD_DATA_W-1:0] ctrl_load_out_data_q;
  logic ctrl_load_done_q;
  logic [LANES_PER_CTRL-1:0] wrap_log_fail_valid;
  gmb_fail_t [LANES_PER_CTRL-1:0] wrap_log_fail;
  logic [LANES_PER_CTRL-1:0][STAMP_W-1:0] wrap_log_mark;
  logic [LANES_PER_CTRL-1:0] wrap_log_mark_inf;
  logic [LANES_PER_CTRL-1:0] wrap_log_busy;
  logic [LANES_PER_CTRL-1:0] wrap_log_want;
  logic [LANES_PER_CTRL-1:0] wrap_log_release;
  logic [LANES_PER_CTRL-1:0] log_wrap_pool_grant;
  logic [LANES_PER_CTRL-1:0] log_wrap_pool_wait;
  logic [LANES_PER_CTRL-1:0] log_wrap_fail_credit;

  // program store
  gmb_algo_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .access_store_write(access_ctrl_prog_wr.valid &&
                          (int'(access_ctrl_prog_wr.ctrl) == int'(CTRL_INDEX))),
      .access_store_write_index(access_ctrl_prog_wr.index),
      .access_store_write_data(access_ctrl_prog_wr.data),
      .access_store_read_index(access_ctrl_prog_sel_index),
      .store_access_read_data(ctrl_access_prog_rdata),
      .store_ctrl_prog(store_ctrl_prog),
      .store_ctrl_concurrent(ctrl_sched_prog_concurrent)
  );

  // load broadcast
  // The first word leaves in the cycle after run_clear, so the algorithm and settings
  // must be valid from the run_clear cycle on.
  always_comb begin
    case (sched_ctrl_algo)
      ALGO_MARCH_X: ctrl_load_prog = PROG_MARCH_X;
      ALGO_PROG: ctrl_load_prog = store_ctrl_prog;
      ALGO_MARCH_CM_2P: ctrl_load_prog = PROG_MARCH_CM_2P;
      default: ctrl_load_prog = PROG_MARCH_CM;
    endcase
  end

  assign ctrl_load_send = sched_ctrl_run_clear || ctrl_load_active_q;
  assign ctrl_load_send_index = sched_ctrl_run_clear ? '0 : ctrl_load_index_q;

  always_comb begin
    ctrl_load_settings = '0;
    ctrl_load_settings.elem_count = ctrl_load_prog.elem_count;
    ctrl_load_settings.bg = sched_ctrl_settings.bg;
    ctrl_load_settings.col_fast = sched_ctrl_settings.col_fast;
    ctrl_load_settings.either_down = sched_ctrl_settings.either_down;
    ctrl_load_settings.ecc = sched_ctrl_settings.ecc;
    ctrl_load_settings.walk_passes = sched_ctrl_settings.walk_passes;
  end

  always_comb begin
    ctrl_load_range = '0;
    ctrl_load_range.row_first = sched_ctrl_settings.row_first;
    ctrl_load_range.row_last = sched_ctrl_settings.row_last;
  end

  always_comb begin
    if (ctrl_load_send_index == LOAD_IDX_SETTINGS) begin
      ctrl_load_send_data = ctrl_load_settings;
    end else if (ctrl_load_send_index == LOAD_IDX_RANGE) begin
      ctrl_load_send_data = ctrl_load_range;
    end else begin
      ctrl_load_send_data = ctrl_load_prog.elems[ctrl_load_send_index[ELEM_IDX_W-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_load_active_q <= 1'b0;
      ctrl_load_index_q  <= '0;
    end else if (sched_ctrl_abort) begin
      ctrl_load_active_q <= 1'b0;
      ctrl_load_index_q  <= '0;
    end else if (ctrl_load_send) begin
      ctrl_load_active_q <= (ctrl_load_send_index != LOAD_IDX_LAST);
      ctrl_load_index_q  <= ctrl_load_send_index + LOAD_IDX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_load_valid_q <= 1'b0;
    end else begin
      ctrl_load_valid_q <= ctrl_load_send && !sched_ctrl_abort;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_load_out_index_q <= '0;
      ctrl_load_out_data_q  <= '0;
    end else if (ctrl_load_send) begin
      ctrl_load_out_index_q <= ctrl_load_send_index;
      ctrl_load_out_data_q  <= ctrl_load_send_data;
    end
  end

  // done rises in the cycle after the last word, never together with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_load_done_q <= 1'b0;
    end else if (sched_ctrl_run_clear || sched_ctrl_abort) begin
      ctrl_load_done_q <= 1'b0;
    end else if (ctrl_load_valid_q && (ctrl_load_out_index_q == LOAD_IDX_LAST)) begin
      ctrl_load_done_q <= 1'b1;
    end
  end

  assign ctrl_wrap_load_valid = ctrl_load_valid_q;
  assign ctrl_wrap_load_index = ctrl_load_out_index_q;
  assign ctrl_wrap_load_data  = ctrl_load_out_data_q;
  assign ctrl_sched_load_done = ctrl_load_done_q;

  // lane words
  always_comb begin
    wrap_log_fail_valid = '0;
    wrap_log_fail = '0;
    wrap_log_mark = '0;
    wrap_log_mark_inf = '1;
    wrap_log_busy = '0;
    wrap_log_want = '0;
    wrap_log_release = '0;
    for (int lane = 0; lane < int'(LANE_COUNT); lane++) begin
      wrap_log_busy[lane] = wrap_ctrl_link[LANE_MACRO[lane]].lane_busy;
      wrap_log_want[lane] = wrap_ctrl_link[LANE_MACRO[lane]].pool_want;
      wrap_log_release[lane] = wrap_ctrl_link[LANE_MACRO[lane]].pool_release;
      wrap_log_fail_valid[lane] = wrap_ctrl_link[LANE_MACRO[lane]].fail_valid;
      wrap_log_fail[lane] = wrap_ctrl_link[LANE_MACRO[lane]].fail;
      wrap_log_mark[lane] = wrap_ctrl_link[LANE_MACRO[lane]].mark;
      wrap_log_mark_inf[lane] = wrap_ctrl_link[LANE_MACRO[lane]].mark_inf;
    end
  end

  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_credit
    if ((int'(MACRO_CFG[macro].ctrl) == int'(CTRL_INDEX)) && (macro_lane(
            macro
        ) < LANES_PER_CTRL)) begin : g_own
      assign ctrl_wrap_fail_credit[macro] = log_wrap_fail_credit[macro_lane(macro)];
      assign ctrl_wrap_pool_grant[macro]  = log_wrap_pool_grant[macro_lane(macro)];
      assign ctrl_wrap_pool_wait[macro]   = log_wrap_pool_wait[macro_lane(macro)];
    end else begin : g_other
      assign ctrl_wrap_fail_credit[macro] = 1'b0;
      assign ctrl_wrap_pool_grant[macro]  = 1'b0;
      assign ctrl_wrap_pool_wait[macro]   = 1'b0;
    end
  end

  // credits of lanes that no macro of the table uses
  logic unused_credit;

  assign unused_credit = ^{log_wrap_fail_credit, log_wrap_pool_grant, log_wrap_pool_wait};

  // fail merge and log
  gmb_diag_log #(
      .LANE_USED  (LANE_USED),
      .LANE_MACRO (LANE_MACRO),
      .LOG_DEPTH  (LOG_DEPTH),
      .LINK_STAGES(LINK_STAGES)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .sched_log_clear(sched_ctrl_run_clear || sched_ctrl_abort),
      .sched_log_clear_next(sched_ctrl_log_clear_next),
      .wrap_log_fail_valid(wrap_log_fail_valid),
      .wrap_log_fail(wrap_log_fail),
      .wrap_log_mark(wrap_log_mark),
      .wrap_log_mark_inf(wrap_log_mark_inf),
      .wrap_log_busy(wrap_log_busy),
      .wrap_log_want(wrap_log_want),
      .wrap_log_release(wrap_log_release),
      .log_wrap_fail_credit(log_wrap_fail_credit),
      .log_wrap_pool_grant(log_wrap_pool_grant),
      .log_wrap_pool_wait(log_wrap_pool_wait),
      .log_sched_drained(ctrl_sched_drained),
      .log_sched_blocked(ctrl_sched_log_blocked),
      .access_log_pop(access_ctrl_log_pop),
      .log_access_head(ctrl_access_log_head),
      .log_hub_write(ctrl_hub_log_write),
      .log_hub_entry(ctrl_hub_log_entry)
  );

endmodule
