module gmb_diag_log_chk
  import gmb_pkg::*;
#(
    parameter logic [LANES_PER_CTRL-1:0] LANE_USED = '0,
    parameter logic [LANES_PER_CTRL-1:0][MACRO_IDX_W-1:0] LANE_MACRO = '0
) (
    input logic clk,
    input logic rst_n,
    input logic sched_log_clear,
    input logic merge_clear_q,
    input logic [LANES_PER_CTRL-1:0][STAMP_W-1:0] wrap_log_mark,
    input logic [LANES_PER_CTRL-1:0] wrap_log_mark_inf,
    input logic [LANES_PER_CTRL-1:0] slot_key_entry,
    input logic [LANES_PER_CTRL-1:0] slot_key_inf,
    input logic [LANES_PER_CTRL-1:0][STAMP_W-1:0] slot_key_stamp,
    input logic [LANES_PER_CTRL-1:0] slot_next_entry,
    input logic [LANES_PER_CTRL-1:0] slot_next_inf,
    input logic [LANES_PER_CTRL-1:0][STAMP_W-1:0] slot_next_stamp,
    input logic fifo_merge_full,
    input logic [LANES_PER_CTRL-1:0] merge_slot_pop,
    input logic merge_write,
    input gmb_log_t merge_entry,
    input logic [LANES_PER_CTRL-1:0] log_wrap_credit_q,
    input logic [LANES_PER_CTRL-1:0] log_wrap_fail_credit,
    input logic log_sched_blocked
);

  localparam int unsigned KEY_W = STAMP_W + LANE_IDX_W;

  logic [LANES_PER_CTRL-1:0][STAMP_W-1:0] mark_max_q;
  logic [LANES_PER_CTRL-1:0] mark_inf_seen_q;
  logic [LANE_IDX_W-1:0] write_lane;
  logic [KEY_W-1:0] write_key;
  logic [KEY_W-1:0] last_key_q;
  logic last_valid_q;
  logic write_is_minimum;
  logic flat_entry;
  logic [KEY_W-1:0] flat_key;
  logic flat_entry_q;
  logic [KEY_W-1:0] flat_key_q;

  always_comb begin
    write_lane = '0;
    for (int lane = 0; lane < LANES_PER_CTRL; lane++) begin
      if (merge_slot_pop[lane]) begin
        write_lane = LANE_IDX_W'(lane);
      end
    end
  end

  assign write_key = {merge_entry.fail.stamp, write_lane};

  // Any mark seen since the lane left the idle state bounds every entry not yet arrived,
  // so the largest one is what the merge may rely on. It is registered like the marks in
  // the slots.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_max_q <= '0;
      mark_inf_seen_q <= '1;
    end else begin
      for (int lane = 0; lane < LANES_PER_CTRL; lane++) begin
        if (wrap_log_mark_inf[lane]) begin
          mark_inf_seen_q[lane] <= 1'b1;
        end else if (mark_inf_seen_q[lane] || (wrap_log_mark[lane] > mark_max_q[lane])) begin
          mark_inf_seen_q[lane] <= 1'b0;
          mark_max_q[lane] <= wrap_log_mark[lane];
        end
      end
    end
  end

  always_comb begin
    write_is_minimum = 1'b1;
    for (int lane = 0; lane < LANES_PER_CTRL; lane++) begin
      if (LANE_USED[lane] && (LANE_IDX_W'(lane) != write_lane)) begin
        if (slot_key_entry[lane]) begin
          write_is_minimum &= ({slot_key_stamp[lane], LANE_IDX_W'(lane)} > write_key);
        end else if (!mark_inf_seen_q[lane]) begin
          write_is_minimum &= ({mark_max_q[lane], LANE_IDX_W'(lane)} > write_key);
        end
      end
    end
  end

  // Plain minimum over every lane once this cycle's pop has taken effect. The merge must
  // write exactly this entry in the next cycle whenever the log has room.
  always_comb begin
    logic lane_entry;
    logic lane_inf;
    logic [STAMP_W-1:0] lane_stamp;
    logic flat_inf;
    flat_entry = 1'b0;
    flat_inf   = 1'b1;
    flat_key   = '0;
    for (int lane = LANES_PER_CTRL - 1; lane >= 0; lane--) begin
      lane_entry = merge_slot_pop[lane] ? slot_next_entry[lane] : slot_key_entry[lane];
      lane_inf   = merge_slot_pop[lane] ? slot_next_inf[lane] : slot_key_inf[lane];
      lane_stamp = merge_slot_pop[lane] ? slot_next_stamp[lane] : slot_key_stamp[lane];
      if (!lane_inf && (flat_inf || ({lane_stamp, LANE_IDX_W'(lane)} <= flat_key))) begin
        flat_inf   = 1'b0;
        flat_entry = lane_entry;
        flat_key   = {lane_stamp, LANE_IDX_W'(lane)};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flat_entry_q <= 1'b0;
      flat_key_q   <= '0;
    end else begin
      flat_entry_q <= flat_entry && !sched_log_clear;
      flat_key_q   <= flat_key;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_key_q   <= '0;
    end else if (sched_log_clear) begin
      last_valid_q <= 1'b0;
    end else if (merge_write) begin
      last_valid_q <= 1'b1;
      last_key_q   <= write_key;
    end
  end

  clear_copy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) merge_clear_q == sched_log_clear);

  merge_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(merge_slot_pop));

  merge_pop_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) merge_write == (|merge_slot_pop));

  merge_pop_from_filled_lane :
  assert property (@(posedge clk) disable iff (!rst_n) ((merge_slot_pop & ~slot_key_entry) == '0));

  merge_entry_matches_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write |-> (merge_entry.fail.stamp == slot_key_stamp[write_lane]) &&
      (merge_entry.macro == LANE_MACRO[write_lane]));

  merge_entry_is_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) merge_write |-> write_is_minimum);

  merge_writes_when_able :
  assert property (@(posedge clk) disable iff (!rst_n)
      flat_entry_q && !fifo_merge_full && !sched_log_clear |-> merge_write);

  merge_writes_flat_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write |-> flat_entry_q && (write_key == flat_key_q));

  merge_order_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write && last_valid_q |-> (write_key >= last_key_q));

  // full log level for the scheduler's stopped flag
  full_log_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_merge_full |-> !merge_write);

  blocked_on_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_merge_full && (slot_key_entry != '0) && !sched_log_clear) |=> log_sched_blocked);

  blocked_only_on_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fifo_merge_full && (slot_key_entry != '0) && !sched_log_clear) |=> !log_sched_blocked);

  credit_for_write :
  assert property (@(posedge clk) disable iff (!rst_n) (log_wrap_credit_q == $past(
      merge_slot_pop
  )));

  credit_for_used_lane :
  assert property (@(posedge clk) disable iff (!rst_n) ((log_wrap_fail_credit & ~LANE_USED) == '0));

endmodule

bind gmb_diag_log gmb_diag_log_chk #(
    .LANE_USED (LANE_USED),
    .LANE_MACRO(LANE_MACRO)
) u_diag_log_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_log_clear(sched_log_clear),
    .merge_clear_q(merge_clear_q),
    .wrap_log_mark(wrap_log_mark),
    .wrap_log_mark_inf(wrap_log_mark_inf),
    .slot_key_entry(slot_key_entry),
    .slot_key_inf(slot_key_inf),
    .slot_key_stamp(slot_key_stamp),
    .slot_next_entry(slot_next_entry),
    .slot_next_inf(slot_next_inf),
    .slot_next_stamp(slot_next_stamp),
    .fifo_merge_full(fifo_merge_full),
    .merge_slot_pop(merge_slot_pop),
    .merge_write(merge_write),
    .merge_entry(merge_entry),
    .log_wrap_credit_q(log_wrap_credit_q),
    .log_wrap_fail_credit(log_wrap_fail_credit),
    .log_sched_blocked(log_sched_blocked)
);
