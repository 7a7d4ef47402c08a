module gmb_fail_slots
  import gmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sched_slots_clear,
    input logic wrap_slots_push,
    input gmb_fail_t wrap_slots_fail,
    input logic [STAMP_W-1:0] wrap_slots_mark,
    input logic wrap_slots_mark_inf,
    input logic merge_slots_pop,
    output gmb_fail_t slots_merge_head,
    output logic slots_merge_key_entry,
    output logic slots_merge_key_inf,
    output logic [STAMP_W-1:0] slots_merge_key_stamp,
    output logic slots_merge_next_entry,
    output logic slots_merge_next_inf,
    output logic [STAMP_W-1:0] slots_merge_next_stamp,
    output logic slots_sched_drained
);

  localparam int unsigned COUNT_W = $clog2(FAIL_CREDITS + 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(FAIL_CREDITS);

  logic push;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_after_pop;
  gmb_fail_t head_q;
  gmb_fail_t second_q;
  logic [STAMP_W-1:0] mark_q;
  logic mark_inf_q;

  assign push = wrap_slots_push && !sched_slots_clear;
  assign count_after_pop = count_q - COUNT_W'(merge_slots_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (sched_slots_clear) begin
      count_q <= '0;
    end else begin
      count_q <= count_after_pop + COUNT_W'(push);
    end
  end

  // the head always sits in the first slot, a pop moves the second one up
  always_ff @(posedge clk) begin
    if (push && (count_after_pop == '0)) begin
      head_q <= wrap_slots_fail;
    end else if (merge_slots_pop) begin
      head_q <= second_q;
    end
  end

  always_ff @(posedge clk) begin
    if (push && (count_after_pop == COUNT_W'(1))) begin
      second_q <= wrap_slots_fail;
    end
  end

  // The mark is registered in the same edge as the entry of its word, because it only
  // bounds the entries sent after that one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
      mark_inf_q <= 1'b1;
    end else begin
      mark_q <= wrap_slots_mark;
      mark_inf_q <= wrap_slots_mark_inf;
    end
  end

  // merge keys as the slots stand and after a pop of the head
  assign slots_merge_head = head_q;
  assign slots_merge_key_entry = (count_q != '0);
  assign slots_merge_key_inf = (count_q == '0) && mark_inf_q;
  assign slots_merge_key_stamp = (count_q != '0) ? head_q.stamp : mark_q;
  assign slots_merge_next_entry = (count_q == COUNT_FULL);
  assign slots_merge_next_inf = (count_q != COUNT_FULL) && mark_inf_q;
  assign slots_merge_next_stamp = (count_q == COUNT_FULL) ? second_q.stamp : mark_q;
  assign slots_sched_drained = (count_q == '0) && mark_inf_q;

endmodule
