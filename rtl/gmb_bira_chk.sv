module gmb_bira_chk
  import gmb_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 2
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic wrap_bira_run_en,
    input logic wrap_bira_not_analysed,
    input logic clear,
    input logic flush,
    input logic accept,
    input logic stage_valid,
    input logic push,
    input logic search_start,
    input logic pop,
    input logic head_valid,
    input logic alloc,
    input logic unrep,
    input logic [7:0] queue_count,
    input logic [SPARE_MAX-1:0] row_free,
    input logic [SPARE_MAX-1:0] col_free,
    input logic [SPARE_MAX-1:0] used_row_en_q,
    input logic [SPARE_MAX-1:0] used_col_en_q,
    input logic [SPARE_MAX-1:0] loop_row_en,
    input logic [SPARE_MAX-1:0] loop_col_en,
    input gmb_repair_t used,
    input gmb_bira_t bira_wrap_result
    // verilator lint_on UNUSEDSIGNAL
);

  gmb_bira_t result;
  logic [7:0] held_q;
  logic [7:0] count_next;

  assign result = bira_wrap_result;

  // cycles of the run so far in which the loop kept its head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (clear) begin
      held_q <= '0;
    end else if (head_valid && !pop && !unrep && (held_q != '1)) begin
      held_q <= held_q + 1'b1;
    end
  end

  assign count_next = queue_count + 8'(push) - 8'(pop && head_valid);

  // the queue takes every fail the lane pushes
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 8'(QUEUE_DEPTH))
  else $error("analyzer queue holds more than its depth");

  assert property (@(posedge clk) disable iff (!rst_n)
      push && !(pop && head_valid) |-> queue_count < 8'(QUEUE_DEPTH))
  else $error("analyzer queue overflow");

  // the queue bound rests on this: only an allocation keeps the head for another cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !pop && !unrep && !clear |-> alloc)
  else $error("analyzer keeps a fail without an allocation");

  // the bound: one fail beyond the held cycles, and no more held cycles than spares
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= held_q + 8'd1)
  else $error("analyzer queue holds more than one fail beyond the held cycles");

  assert property (@(posedge clk) disable iff (!rst_n) held_q <= 8'(QUEUE_DEPTH - 1))
  else $error("analyzer keeps its head in more cycles than it has spares");

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> wrap_bira_run_en)
  else $error("analyzer takes a fail outside a run cycle");

  // reduced fail stage
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> stage_valid)
  else $error("analyzer stage drops an accepted fail");

  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> !stage_valid)
  else $error("analyzer stage pushes a fail that was not accepted");

  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !stage_valid && (queue_count == '0))
  else $error("analyzer stage or queue survives a flush");

  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> queue_count == $past(count_next))
  else $error("analyzer queue does not take the staged fail");

  assert property (@(posedge clk) disable iff (!rst_n) search_start |-> unrep || !stage_valid)
  else $error("analyzer search starts with a staged fail");

  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> !result.done)
  else $error("analyzer holds a staged fail after done");

  assert property (@(posedge clk) disable iff (!rst_n)
      ((loop_row_en & ~row_free) == '0) && ((loop_col_en & ~col_free) == '0))
  else $error("analyzer allocates a spare that was not free at START");

  // result
  assert property (@(posedge clk) disable iff (!rst_n) result.done && !clear |=> result.done)
  else $error("analyzer done falls without a clear");

  assert property (@(posedge clk) disable iff (!rst_n) result.done && !clear |=> $stable(
      bira_wrap_result
  ))
  else $error("analyzer result changes after done");

  assert property (@(posedge clk) disable iff (!rst_n) result.repairable |-> result.done)
  else $error("analyzer repairable without done");

  assert property (@(posedge clk) disable iff (!rst_n)
      result.done |-> ((result.row_new & ~row_free) == '0) && ((result.col_new & ~col_free) == '0))
  else $error("analyzer result takes a slot that was not free at START");

  assert property (@(posedge clk) disable iff (!rst_n)
      result.done |-> (result.alloc.row_en == (used_row_en_q | result.row_new)) &&
      (result.alloc.col_en == (used_col_en_q | result.col_new)))
  else $error("analyzer allocation is not the spares in use and the new ones");

  assert property (@(posedge clk) disable iff (!rst_n)
      result.done && !result.repairable |-> (result.row_new == '0) && (result.col_new == '0))
  else $error("unrepairable macro has a new spare");

  // a run that is not analysed
  assert property (@(posedge clk) disable iff (!rst_n) wrap_bira_not_analysed |-> !accept)
  else $error("analyzer takes a fail in a run that is not analysed");

  assert property (@(posedge clk) disable iff (!rst_n) wrap_bira_not_analysed |-> !search_start)
  else $error("analyzer searches in a run that is not analysed");

  assert property (@(posedge clk) disable iff (!rst_n)
      result.not_analysed |-> result.done && !result.repairable &&
      (result.row_new == '0) && (result.col_new == '0) && (result.alloc == used))
  else $error("result not analysed is not done with the spares in use and no new spare");

  // A new spare never names the row or data bit of another spare of its kind. Two spares in
  // use at START can share one when the fuse image gives them the same address.
  for (genvar slot = 0; slot < SPARE_MAX; slot++) begin : g_new_apart
    for (genvar other = 0; other < SPARE_MAX; other++) begin : g_other
      if (other != slot) begin : g_pair
        assert property (@(posedge clk) disable iff (!rst_n)
            result.done && result.row_new[slot] && result.alloc.row_en[other] |->
            result.alloc.row_addr[slot] != result.alloc.row_addr[other])
        else $error("analyzer puts new spare row %0d on the row of spare row %0d", slot, other);

        assert property (@(posedge clk) disable iff (!rst_n)
            result.done && result.col_new[slot] && result.alloc.col_en[other] |->
            result.alloc.col_addr[slot] != result.alloc.col_addr[other])
        else
          $error("analyzer puts new spare column %0d on the bit of spare column %0d", slot, other);
      end
    end
  end

endmodule
