module gmb_fail_pool_chk
  import gmb_pkg::*;
#(
    parameter logic [LANES_PER_CTRL-1:0] LANE_USED = '0,
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear_q,
    input logic [LANES_PER_CTRL-1:0] holder_q,
    input logic [LANES_PER_CTRL-1:0] grant_q,
    input logic [LANES_PER_CTRL-1:0] want_lanes,
    input logic [LANES_PER_CTRL-1:0] wait_q,
    input logic [LANES_PER_CTRL-1:0] wrap_pool_release,
    input logic [LANES_PER_CTRL-1:0] slots_pool_push,
    input logic [LANES_PER_CTRL-1:0] slots_pool_pop,
    input logic push,
    input logic pop,
    input logic [7:0] count
);

  localparam logic [7:0] COUNT_FULL = 8'(DEPTH);

  pool_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(holder_q));

  pool_holder_used :
  assert property (@(posedge clk) disable iff (!rst_n) (holder_q & ~LANE_USED) == '0);

  pool_grant_to_holder :
  assert property (@(posedge clk) disable iff (!rst_n) grant_q != '0 |-> grant_q == holder_q);

  pool_grant_to_wanting :
  assert property (@(posedge clk) disable iff (!rst_n)
      holder_q == '0 && !clear_q && want_lanes != '0 |=> (holder_q & $past(
      want_lanes
  )) != '0);

  pool_wait_to_holder :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      wait_q
  ) && (wait_q & ~$past(
      holder_q
  )) == '0);

  pool_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_FULL);

  pool_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count < COUNT_FULL);

  pool_pop_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  pool_only_holder_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((slots_pool_push | slots_pool_pop) & ~holder_q) == '0);

  pool_empty_at_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wrap_pool_release & holder_q) != '0 && !clear_q |-> count == '0 && !push);

endmodule

bind gmb_fail_pool gmb_fail_pool_chk #(
    .LANE_USED(LANE_USED),
    .DEPTH(DEPTH)
) u_fail_pool_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear_q(clear_q),
    .holder_q(holder_q),
    .grant_q(grant_q),
    .want_lanes(want_lanes),
    .wait_q(wait_q),
    .wrap_pool_release(wrap_pool_release),
    .slots_pool_push(slots_pool_push),
    .slots_pool_pop(slots_pool_pop),
    .push(push),
    .pop(pop),
    .count(8'(count_q))
);
