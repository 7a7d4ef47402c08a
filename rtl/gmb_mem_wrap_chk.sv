module gmb_mem_wrap_chk
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned LINK_STAGES = 3
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    input logic win_rst_n,
    // verilator lint_on SYNCASYNCNET
    input gmb_link_down_t hub_wrap_link,
    input gmb_link_up_t wrap_hub_link,
    input logic [7:0] credit_q,
    input logic pool_held_q,
    input logic lane_wrap_push,
    input gmb_fail_t lane_wrap_push_entry,
    input logic run_clear,
    input logic run_not_analysed,
    input gmb_ecc_event_t collar_wrap_ecc_event,
    input gmb_win_down_t hub_wrap_win,
    input logic collar_wrap_win_stall
    // verilator lint_on UNUSEDSIGNAL
);

  localparam logic [7:0] OWN_CREDITS = 8'(FAIL_CREDITS);
  localparam logic [7:0] HOLDER_CREDITS = 8'(fail_round_trip(LINK_STAGES));

  logic sent_q;
  logic [STAMP_W-1:0] last_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
      last_sent_q <= '0;
    end else if (hub_wrap_link.run_clear) begin
      sent_q <= 1'b0;
    end else if (wrap_hub_link.fail_valid) begin
      sent_q <= 1'b1;
      last_sent_q <= wrap_hub_link.fail.stamp;
    end
  end

  credit_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_q <= (pool_held_q ? HOLDER_CREDITS : OWN_CREDITS))
  else $error("fail credits above the hub's slots");

  pool_grant_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) hub_wrap_link.pool_grant |-> !pool_held_q)
  else $error("pool granted to a lane that holds it");

  pool_want_without_pool :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_hub_link.pool_want |-> !pool_held_q)
  else $error("pool wanted by the lane that holds it");

  pool_release_busy_on_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_hub_link.pool_release && $past(
      wrap_hub_link.lane_busy
  ) |-> $past(
      hub_wrap_link.pool_wait
  ))
  else $error("pool released by a busy lane that no other lane waits for");

  pool_release_with_all_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrap_hub_link.pool_release |-> !pool_held_q && $past(
      credit_q
  ) == HOLDER_CREDITS)
  else $error("pool released without all of its credits");

  assert property (@(posedge clk) disable iff (!rst_n) wrap_hub_link.fail_valid |-> $past(
      credit_q
  ) != '0)
  else $error("fail entry sent without a credit");

  assert property (@(posedge clk) disable iff (!rst_n)
      wrap_hub_link.fail_valid && sent_q |-> wrap_hub_link.fail.stamp >= last_sent_q)
  else $error("fail entries sent out of stamp order");

  // mark rule
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      hub_wrap_link.run_clear
  ) |-> wrap_hub_link.mark >= $past(
      wrap_hub_link.mark
  ))
  else $error("mark went back within a run");

  assert property (@(posedge clk) disable iff (!rst_n) wrap_hub_link.fail_valid && !$past(
      hub_wrap_link.run_clear
  ) |-> wrap_hub_link.fail.stamp >= $past(
      wrap_hub_link.mark
  ) && !$past(
      wrap_hub_link.mark_inf
  ))
  else $error("fail entry below the mark already sent");

  assert property (@(posedge clk) disable iff (!rst_n)
      wrap_hub_link.lane_finish |=> !wrap_hub_link.lane_finish && !wrap_hub_link.lane_busy)
  else $error("lane finish is not a single pulse");

  // ecc entries
  assert property (@(posedge clk) disable iff (!rst_n) wrap_hub_link.lane_fail && !$past(
      wrap_hub_link.lane_fail
  ) && !$past(
      hub_wrap_link.run_clear
  ) |-> $past(
      lane_wrap_push && !lane_wrap_push_entry.info
  ))
  else $error("lane_fail raised without a fail entry");

  lane_fail_on_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lane_wrap_push && !lane_wrap_push_entry.info && !run_clear |=> wrap_hub_link.lane_fail)
  else $error("fail entry pushed without raising lane_fail");

  lane_fail_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrap_hub_link.lane_fail && !run_clear |=> wrap_hub_link.lane_fail)
  else $error("lane_fail fell within a run");

  assert property (@(posedge clk) disable iff (!rst_n)
      wrap_hub_link.bira.not_analysed |->
      wrap_hub_link.bira.done && !wrap_hub_link.bira.repairable &&
      wrap_hub_link.bira.row_new == '0 && wrap_hub_link.bira.col_new == '0)
  else $error("not-analysed verdict that is not done, is repairable or has a new spare");

  assert property (@(posedge clk) disable iff (!rst_n)
      wrap_hub_link.bira.not_analysed |-> run_not_analysed)
  else $error("not-analysed verdict of a run in raw mode");

  assert property (@(posedge clk) disable iff (!rst_n) !cfg_ecc(
      CFG
  ) |-> !run_not_analysed && wrap_hub_link.ecc_event == '0 && collar_wrap_ecc_event == '0)
  else $error("ecc level or event on an entry without ecc");

  assert property (@(posedge clk) disable iff (!rst_n) wrap_hub_link.ecc_event.valid |-> $past(
      collar_wrap_ecc_event.valid
  ) && wrap_hub_link.ecc_event == $past(
      collar_wrap_ecc_event
  ))
  else $error("ecc event on the link is not the collar's of the cycle before");

  // Leave out an event sampled on the reset release edge, which the reset flops drop. The
  // disable condition reads the current rst_n, already high after that edge.
  ecc_event_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && collar_wrap_ecc_event.valid |=>
      wrap_hub_link.ecc_event.valid && wrap_hub_link.ecc_event == $past(
      collar_wrap_ecc_event
  ))
  else $error("ecc event of the collar dropped or changed on its way to the link");

  // the repair segment holds its outputs through every window operation at the macro pins
  window_inside_repair_hold :
  assert property (@(posedge clk) disable iff (!win_rst_n)
      hub_wrap_win.open |-> collar_wrap_win_stall)
  else $error("window operation at the macro pins without the repair hold");

endmodule
