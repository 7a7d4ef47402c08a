module gmb_fail_slots
  import gmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sched_slots_clear_next,
    input logic wrap_slots_push,
    input gmb_fail_t wrap_slots_fail,
    input logic [STAMP_W-1:0] wrap_slots_mark,
    input logic wrap_slots_mark_inf,
    input logic merge_slots_pop,
    input logic pool_slots_held,
    input logic pool_slots_filled,
    input gmb_fail_t pool_slots_head,
    output logic slots_pool_push,
    output logic slots_pool_pop,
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
  localparam int unsigned SLOTS = 2;

  logic clear_q;
  logic link_push;
  logic kept_push;
  logic popped_push;
  logic push;
  gmb_fail_t push_entry;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] kept_count;
  logic [COUNT_W-1:0] popped_count;
  logic filled_q;
  logic full_q;
  logic read_slot_q;
  logic write_slot_q;
  gmb_fail_t [SLOTS-1:0] slot_q;
  logic [STAMP_W-1:0] read_stamp;
  logic [STAMP_W-1:0] other_stamp;
  logic [STAMP_W-1:0] kept_key_stamp;
  logic [STAMP_W-1:0] kept_next_stamp;
  logic [STAMP_W-1:0] popped_key_stamp;
  logic [STAMP_W-1:0] popped_next_stamp;
  logic [STAMP_W-1:0] key_stamp_q;
  logic [STAMP_W-1:0] next_stamp_q;
  logic mark_inf_q;

  // own copy of the log clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= sched_slots_clear_next;
    end
  end

  assign link_push = wrap_slots_push && !clear_q;

  // While the pool holds entries of this lane both slots are full, the link's entries go
  // behind them into the pool, and every pop of the head is refilled from the pool.
  // Without pool entries an entry that finds both slots full and no pop goes to the pool,
  // which only the holder can do, because its own two credits cover only the slots.
  always_comb begin
    if (pool_slots_filled) begin
      kept_push = 1'b0;
      popped_push = !clear_q;
      slots_pool_push = link_push;
      slots_pool_pop = merge_slots_pop && !clear_q;
      push_entry = pool_slots_head;
    end else begin
      kept_push = link_push && (count_q != COUNT_FULL);
      popped_push = link_push;
      slots_pool_push = link_push && (count_q == COUNT_FULL) && !merge_slots_pop && pool_slots_held;
      slots_pool_pop = 1'b0;
      push_entry = wrap_slots_fail;
    end
  end

  assign push = merge_slots_pop ? popped_push : kept_push;

  // Every state is formed once for a pop of the head and once without, and the pop only
  // picks one of the two at the flops, because it arrives late from the merge.
  assign kept_count = clear_q ? '0 : count_q + COUNT_W'(kept_push);
  assign popped_count = clear_q ? '0 : count_q - COUNT_W'(1) + COUNT_W'(popped_push);

  // count with its empty and full flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      filled_q <= 1'b0;
      full_q   <= 1'b0;
    end else if (merge_slots_pop) begin
      count_q  <= popped_count;
      filled_q <= popped_count != '0;
      full_q   <= popped_count == COUNT_FULL;
    end else begin
      count_q  <= kept_count;
      filled_q <= kept_count != '0;
      full_q   <= kept_count == COUNT_FULL;
    end
  end

  // The entries stay in the slot they were pushed into and the head is chosen by the read
  // pointer, so a pop flips one flop instead of steering every payload bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q  <= 1'b0;
      write_slot_q <= 1'b0;
    end else if (clear_q) begin
      read_slot_q  <= 1'b0;
      write_slot_q <= 1'b0;
    end else begin
      if (merge_slots_pop) begin
        read_slot_q <= !read_slot_q;
      end
      if (push) begin
        write_slot_q <= !write_slot_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (push && (write_slot_q == 1'(slot))) begin
        slot_q[slot] <= push_entry;
      end
    end
  end

  // keys of the first two entries after this cycle's push, without a pop and with one
  assign read_stamp  = slot_q[read_slot_q].stamp;
  assign other_stamp = slot_q[!read_slot_q].stamp;

  always_comb begin
    kept_key_stamp = wrap_slots_mark;
    if (kept_count != '0) begin
      kept_key_stamp = (count_q == '0) ? push_entry.stamp : read_stamp;
    end
    kept_next_stamp = wrap_slots_mark;
    if (kept_count == COUNT_FULL) begin
      kept_next_stamp = kept_push ? push_entry.stamp : other_stamp;
    end

    popped_key_stamp = wrap_slots_mark;
    if (popped_count != '0) begin
      popped_key_stamp = (count_q == COUNT_W'(1)) ? push_entry.stamp : other_stamp;
    end
    popped_next_stamp = wrap_slots_mark;
    if (popped_count == COUNT_FULL) begin
      popped_next_stamp = push_entry.stamp;
    end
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
      key_stamp_q  <= merge_slots_pop ? popped_key_stamp : kept_key_stamp;
      next_stamp_q <= merge_slots_pop ? popped_next_stamp : kept_next_stamp;
      mark_inf_q   <= wrap_slots_mark_inf;
    end
  end

  // merge keys as the slots stand and after a pop of the head
  assign slots_merge_head = slot_q[read_slot_q];
  assign slots_merge_key_entry = filled_q;
  assign slots_merge_key_inf = !filled_q && mark_inf_q;
  assign slots_merge_key_stamp = key_stamp_q;
  assign slots_merge_next_entry = full_q;
  assign slots_merge_next_inf = !full_q && mark_inf_q;
  assign slots_merge_next_stamp = next_stamp_q;
  assign slots_sched_drained = !filled_q && mark_inf_q;

endmodule
