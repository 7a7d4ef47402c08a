module gmb_log_fifo_chk
  import gmb_pkg::*;
#(
    parameter int unsigned LOG_DEPTH = 64,
    parameter int unsigned COUNT_W   = 7
) (
    input logic clk,
    input logic rst_n,
    input logic merge_fifo_claim,
    input logic fifo_merge_full,
    input logic merge_fifo_write,
    input logic access_fifo_pop,
    input logic [COUNT_W-1:0] level_q,
    input logic [COUNT_W-1:0] reserved_q,
    input logic head_valid_q,
    input logic fetch_q,
    input logic head_bypass
);

  fifo_claim_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) merge_fifo_claim |-> !fifo_merge_full);

  fifo_write_follows_claim :
  assert property (@(posedge clk) disable iff (!rst_n) merge_fifo_write |-> $past(
      merge_fifo_claim
  ));

  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_fifo_write |-> (level_q < COUNT_W'(LOG_DEPTH)) || access_fifo_pop);

  fifo_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (level_q <= reserved_q) && (reserved_q <= COUNT_W'(LOG_DEPTH)));

  fifo_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) access_fifo_pop |-> head_valid_q);

  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) access_fifo_pop |-> (level_q != 0));

  fifo_head_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid_q |-> (level_q != 0));

  fifo_head_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch_q && head_bypass));

  // an entry in the ram always reaches the head within two cycles
  fifo_head_refilled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((level_q != 0) && !head_valid_q && !fetch_q));

endmodule

bind gmb_log_fifo gmb_log_fifo_chk #(
    .LOG_DEPTH(LOG_DEPTH),
    .COUNT_W  (COUNT_W)
) u_log_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .merge_fifo_claim(merge_fifo_claim),
    .fifo_merge_full(fifo_merge_full),
    .merge_fifo_write(merge_fifo_write),
    .access_fifo_pop(access_fifo_pop),
    .level_q(level_q),
    .reserved_q(reserved_q),
    .head_valid_q(head_valid_q),
    .fetch_q(fetch_q),
    .head_bypass(head_bypass)
);
