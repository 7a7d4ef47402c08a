module gmb_diag_log
  import gmb_pkg::*;
#(
    parameter logic [LANES_PER_CTRL-1:0] LANE_USED = '0,
    parameter logic [LANES_PER_CTRL-1:0][MACRO_IDX_W-1:0] LANE_MACRO = '0,
    parameter int unsigned LOG_DEPTH = 64,
    parameter int unsigned LINK_STAGES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic sched_log_clear,
    input logic sched_log_clear_next,
    // lanes past the controller's own macros are tied off and leave these unread
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LANES_PER_CTRL-1:0] wrap_log_fail_valid,
    input gmb_fail_t [LANES_PER_CTRL-1:0] wrap_log_fail,
    input logic [LANES_PER_CTRL-1:0][STAMP_W-1:0] wrap_log_mark,
    input logic [LANES_PER_CTRL-1:0] wrap_log_mark_inf,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LANES_PER_CTRL-1:0] wrap_log_busy,
    input logic [LANES_PER_CTRL-1:0] wrap_log_want,
    input logic [LANES_PER_CTRL-1:0] wrap_log_release,
    output logic [LANES_PER_CTRL-1:0] log_wrap_fail_credit,
    output logic [LANES_PER_CTRL-1:0] log_wrap_pool_grant,
    output logic [LANES_PER_CTRL-1:0] log_wrap_pool_wait,
    output logic log_sched_drained,
    output logic log_sched_blocked,
    input logic access_log_pop,
    output gmb_log_head_t log_access_head,
    output logic log_hub_write,
    output gmb_log_t log_hub_entry
);

  localparam int unsigned GROUP_LANES = 4;
  localparam int unsigned GROUPS = LANES_PER_CTRL / GROUP_LANES;

  // one exit, because the simulator's coverage loses the count of an arm that returns
  function automatic logic lower_wins(input logic lower_inf, input logic [STAMP_W-1:0] lower_stamp,
                                      input logic higher_inf,
                                      input logic [STAMP_W-1:0] higher_stamp);
    if (lower_inf) begin
      lower_wins = higher_inf;
    end else begin
      lower_wins = higher_inf || (lower_stamp <= higher_stamp);
    end
  endfunction

  localparam int unsigned POOL_DEPTH = fail_pool_credits(LINK_STAGES);

  logic [LANES_PER_CTRL-1:0] merge_slot_pop;
  gmb_fail_t [LANES_PER_CTRL-1:0] slot_head;
  // a controller without macros leaves the pool's outputs unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES_PER_CTRL-1:0] pool_slots_held;
  logic [LANES_PER_CTRL-1:0] pool_slots_filled;
  gmb_fail_t pool_slots_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES_PER_CTRL-1:0] slots_pool_push;
  logic [LANES_PER_CTRL-1:0] slots_pool_pop;
  logic [LANES_PER_CTRL-1:0] slot_drained;

  // merge keys per lane, as stands and after a pop
  logic [LANES_PER_CTRL-1:0] slot_key_entry;
  logic [LANES_PER_CTRL-1:0] slot_key_inf;
  logic [LANES_PER_CTRL-1:0][STAMP_W-1:0] slot_key_stamp;
  logic [LANES_PER_CTRL-1:0] slot_next_entry;
  logic [LANES_PER_CTRL-1:0] slot_next_inf;
  logic [LANES_PER_CTRL-1:0][STAMP_W-1:0] slot_next_stamp;

  // group minima and the final choice
  logic [GROUPS-1:0] group_merge_entry_q;
  logic [GROUPS-1:0] group_merge_inf_q;
  logic [GROUPS-1:0][STAMP_W-1:0] group_merge_stamp_q;
  logic [GROUPS-1:0][GROUP_LANES-1:0] group_merge_lane_q;
  gmb_fail_t [GROUPS-1:0] group_merge_fail;
  logic [GROUPS-1:0][MACRO_IDX_W-1:0] group_merge_macro;
  logic [GROUPS-1:0][GROUPS-1:0] group_lower_wins;
  logic [GROUPS-1:0] merge_group_win;
  logic [GROUPS-1:0] merge_group_pop;
  logic merge_clear_q;
  logic merge_room;
  logic fifo_merge_full;
  logic merge_write;
  gmb_log_t merge_entry;
  logic merge_fifo_write_q;
  gmb_log_t merge_fifo_entry_q;
  logic [LANES_PER_CTRL-1:0] log_wrap_credit_q;
  logic log_sched_blocked_q;

  for (genvar lane = 0; lane < LANES_PER_CTRL; lane++) begin : g_lane
    if (LANE_USED[lane]) begin : g_used
      gmb_fail_slots u_slots (
          .clk(clk),
          .rst_n(rst_n),
          .sched_slots_clear_next(sched_log_clear_next),
          .wrap_slots_push(wrap_log_fail_valid[lane]),
          .wrap_slots_fail(wrap_log_fail[lane]),
          .wrap_slots_mark(wrap_log_mark[lane]),
          .wrap_slots_mark_inf(wrap_log_mark_inf[lane]),
          .merge_slots_pop(merge_slot_pop[lane]),
          .pool_slots_held(pool_slots_held[lane]),
          .pool_slots_filled(pool_slots_filled[lane]),
          .pool_slots_head(pool_slots_head),
          .slots_pool_push(slots_pool_push[lane]),
          .slots_pool_pop(slots_pool_pop[lane]),
          .slots_merge_head(slot_head[lane]),
          .slots_merge_key_entry(slot_key_entry[lane]),
          .slots_merge_key_inf(slot_key_inf[lane]),
          .slots_merge_key_stamp(slot_key_stamp[lane]),
          .slots_merge_next_entry(slot_next_entry[lane]),
          .slots_merge_next_inf(slot_next_inf[lane]),
          .slots_merge_next_stamp(slot_next_stamp[lane]),
          .slots_sched_drained(slot_drained[lane])
      );
    end else begin : g_unused
      assign slot_head[lane] = '0;
      assign slot_key_entry[lane] = 1'b0;
      assign slot_key_inf[lane] = 1'b1;
      assign slot_key_stamp[lane] = '0;
      assign slot_next_entry[lane] = 1'b0;
      assign slot_next_inf[lane] = 1'b1;
      assign slot_next_stamp[lane] = '0;
      assign slot_drained[lane] = 1'b1;
      assign slots_pool_push[lane] = 1'b0;
      assign slots_pool_pop[lane] = 1'b0;
    end
  end

  // credit pool, lent to one lane at a time
  gmb_fail_pool #(
      .LANE_USED(LANE_USED),
      .DEPTH(POOL_DEPTH)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .sched_pool_clear(sched_log_clear),
      .sched_pool_clear_next(sched_log_clear_next),
      .wrap_pool_busy(wrap_log_busy),
      .wrap_pool_want(wrap_log_want),
      .wrap_pool_release(wrap_log_release),
      .wrap_pool_fail_valid(wrap_log_fail_valid),
      .wrap_pool_fail(wrap_log_fail),
      .slots_pool_push(slots_pool_push),
      .slots_pool_pop(slots_pool_pop),
      .pool_slots_held(pool_slots_held),
      .pool_slots_filled(pool_slots_filled),
      .pool_slots_head(pool_slots_head),
      .pool_wrap_grant(log_wrap_pool_grant),
      .pool_wrap_wait(log_wrap_pool_wait)
  );

  // first merge stage, one minimum per group of lanes
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned FIRST = group * GROUP_LANES;

    gmb_diag_group #(
        .GROUP_LANES(GROUP_LANES)
    ) u_group (
        .clk(clk),
        .rst_n(rst_n),
        .sched_group_clear_next(sched_log_clear_next),
        .slot_group_entry(slot_key_entry[FIRST+:GROUP_LANES]),
        .slot_group_inf(slot_key_inf[FIRST+:GROUP_LANES]),
        .slot_group_stamp(slot_key_stamp[FIRST+:GROUP_LANES]),
        .slot_group_next_entry(slot_next_entry[FIRST+:GROUP_LANES]),
        .slot_group_next_inf(slot_next_inf[FIRST+:GROUP_LANES]),
        .slot_group_next_stamp(slot_next_stamp[FIRST+:GROUP_LANES]),
        .merge_group_pop(merge_slot_pop[FIRST+:GROUP_LANES]),
        .merge_group_popped(merge_group_pop[group]),
        .group_merge_entry_q(group_merge_entry_q[group]),
        .group_merge_inf_q(group_merge_inf_q[group]),
        .group_merge_stamp_q(group_merge_stamp_q[group]),
        .group_merge_lane_q(group_merge_lane_q[group])
    );

    // payload of the group winner, selected from registers while the final compare runs
    always_comb begin
      group_merge_fail[group]  = '0;
      group_merge_macro[group] = '0;
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        if (group_merge_lane_q[group][lane]) begin
          group_merge_fail[group] |= slot_head[FIRST+lane];
          group_merge_macro[group] |= LANE_MACRO[FIRST+lane];
        end
      end
    end
  end

  // second merge stage over the registered group minima
  always_comb begin
    group_lower_wins = '0;
    for (int lower = 0; lower < GROUPS; lower++) begin
      for (int higher = lower + 1; higher < GROUPS; higher++) begin
        group_lower_wins[lower][higher] = lower_wins(
          group_merge_inf_q[lower],
          group_merge_stamp_q[lower],
          group_merge_inf_q[higher],
          group_merge_stamp_q[higher]
        );
      end
    end
  end

  always_comb begin
    merge_group_win = '1;
    for (int group = 0; group < GROUPS; group++) begin
      for (int other = 0; other < GROUPS; other++) begin
        if (group < other) begin
          merge_group_win[group] &= group_lower_wins[group][other];
        end else if (group > other) begin
          merge_group_win[group] &= !group_lower_wins[other][group];
        end
      end
    end
  end

  always_comb begin
    merge_entry = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (merge_group_win[group]) begin
        merge_entry.fail |= group_merge_fail[group];
        merge_entry.macro |= group_merge_macro[group];
      end
    end
  end

  // Each group forms its own pop from its win and the registered one-hot lane, so the
  // slots are not steered by one write signal of the whole controller.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_clear_q <= 1'b0;
    end else begin
      merge_clear_q <= sched_log_clear_next;
    end
  end

  assign merge_room = !fifo_merge_full && !merge_clear_q;

  always_comb begin
    merge_slot_pop = '0;
    for (int group = 0; group < GROUPS; group++) begin
      merge_group_pop[group] = merge_group_win[group] && group_merge_entry_q[group] && merge_room;
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        merge_slot_pop[group*GROUP_LANES+lane] = merge_group_pop[group] &&
            group_merge_lane_q[group][lane];
      end
    end
  end

  assign merge_write = |merge_group_pop;

  // write stage ahead of the ram
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_fifo_write_q <= 1'b0;
    end else begin
      merge_fifo_write_q <= merge_write;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_write) begin
      merge_fifo_entry_q <= merge_entry;
    end
  end

  // credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_wrap_credit_q <= '0;
    end else begin
      log_wrap_credit_q <= merge_slot_pop;
    end
  end

  // A credit that meets the clear would come on top of the full set the wrapper takes
  // at run_clear, so it is dropped.
  assign log_wrap_fail_credit = sched_log_clear ? '0 : log_wrap_credit_q;

  always_comb begin
    log_sched_drained = !merge_fifo_write_q && (&slot_drained);
  end

  // entries held back by a full log, none while the clear drops them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_sched_blocked_q <= 1'b0;
    end else begin
      log_sched_blocked_q <= fifo_merge_full && (|slot_key_entry) && !merge_clear_q;
    end
  end

  assign log_sched_blocked = log_sched_blocked_q;

  assign log_hub_write = merge_fifo_write_q;
  assign log_hub_entry = merge_fifo_entry_q;

  // log fifo
  gmb_log_fifo #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .merge_fifo_claim(merge_write),
      .fifo_merge_full(fifo_merge_full),
      .merge_fifo_write(merge_fifo_write_q),
      .merge_fifo_entry(merge_fifo_entry_q),
      .access_fifo_pop(access_log_pop),
      .fifo_access_head(log_access_head)
  );

endmodule
