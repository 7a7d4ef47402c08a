module gmb_fail_slots_chk
  import gmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_q,
    input logic push,
    input logic link_push,
    input logic merge_slots_pop,
    input logic pool_slots_held,
    input logic pool_slots_filled,
    input logic slots_pool_push,
    input logic slots_pool_pop,
    input logic [$clog2(FAIL_CREDITS+1)-1:0] count_q,
    input logic read_slot_q,
    input logic write_slot_q
);

  localparam int unsigned COUNT_W = $clog2(FAIL_CREDITS + 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(FAIL_CREDITS);

  logic [COUNT_W-1:0] count_after_pop;

  assign count_after_pop = count_q - COUNT_W'(merge_slots_pop);

  slots_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (count_after_pop < COUNT_FULL));

  slots_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_FULL);

  slots_pointers_match_count :
  assert property (@(posedge clk) disable iff (!rst_n) (write_slot_q ^ read_slot_q) == count_q[0]);

  slots_pop_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) merge_slots_pop |-> (count_q != 0));

  slots_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n) link_push |-> push || slots_pool_push);

  slots_pool_only_holder :
  assert property (@(posedge clk) disable iff (!rst_n) slots_pool_push |-> pool_slots_held);

  slots_full_under_pool :
  assert property (@(posedge clk) disable iff (!rst_n) pool_slots_filled |-> count_q == COUNT_FULL);

  slots_refill_on_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      slots_pool_pop |-> merge_slots_pop && pool_slots_filled);

  slots_no_pop_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_q |-> !merge_slots_pop);

endmodule

bind gmb_fail_slots gmb_fail_slots_chk u_fail_slots_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear_q(clear_q),
    .push(push),
    .link_push(link_push),
    .merge_slots_pop(merge_slots_pop),
    .pool_slots_held(pool_slots_held),
    .pool_slots_filled(pool_slots_filled),
    .slots_pool_push(slots_pool_push),
    .slots_pool_pop(slots_pool_pop),
    .count_q(count_q),
    .read_slot_q(read_slot_q),
    .write_slot_q(write_slot_q)
);
