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
  logic [COUNT_W-1:0] count_next;
  logic filled_q;
  logic full_q;
  gmb_fail_t head_q;
  gmb_fail_t second_q;
  gmb_fail_t head_next;
  gmb_fail_t second_next;
  logic [STAMP_W-1:0] key_stamp_q;
  logic [STAMP_W-1:0] next_stamp_q;
  logic mark_inf_q;

  assign push = wrap_slots_push && !sched_slots_clear;
  assign count_after_pop = count_q - COUNT_W'(merge_slots_pop);
  assign count_next = sched_slots_clear ? '0 : count_after_pop + COUNT_W'(push);

  // count with its empty and full flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      filled_q <= 1'b0;
      full_q   <= 1'b0;
    end else begin
      count_q  <= count_next;
      filled_q <= count_next != '0;
      full_q   <= count_next == COUNT_FULL;
    end
  end

  // the head always sits in the first slot, a pop moves the second one up
  always_comb begin
    head_next = head_q;
    if (push && (count_after_pop == '0)) begin
      head_next = wrap_slots_fail;
    end else if (merge_slots_pop) begin
      head_next = second_q;
    end
  end

  assign second_next = (push && (count_after_pop == COUNT_W'(1))) ? wrap_slots_fail : second_q;

  always_ff @(posedge clk) begin
    head_q   <= head_next;
    second_q <= second_next;
  end

  // The merge keys are registered as the merge reads them, so that the group compares
  // start from flops rather than from a choice between a slot and the mark. The mark goes
  // in with the same edge as the entry of its word, because it only bounds the entries
  // sent after that one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_stamp_q  <= '0;
      next_stamp_q <= '0;
      mark_inf_q   <= 1'b1;
    end else begin
      key_stamp_q  <= (count_next != '0) ? head_next.stamp : wrap_slots_mark;
      next_stamp_q <= (count_next == COUNT_FULL) ? second_next.stamp : wrap_slots_mark;
      mark_inf_q   <= wrap_slots_mark_inf;
    end
  end

  // merge keys as the slots stand and after a pop of the head
  assign slots_merge_head = head_q;
  assign slots_merge_key_entry = filled_q;
  assign slots_merge_key_inf = !filled_q && mark_inf_q;
  assign slots_merge_key_stamp = key_stamp_q;
  assign slots_merge_next_entry = full_q;
  assign slots_merge_next_inf = !full_q && mark_inf_q;
  assign slots_merge_next_stamp = next_stamp_q;
  assign slots_sched_drained = !filled_q && mark_inf_q;

endmodule
