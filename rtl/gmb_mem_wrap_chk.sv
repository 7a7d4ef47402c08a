module gmb_mem_wrap_chk
  import gmb_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input gmb_link_down_t hub_wrap_link,
    input gmb_link_up_t wrap_hub_link,
    input logic [1:0] credit_q
    // verilator lint_on UNUSEDSIGNAL
);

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

  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= 2'(FAIL_CREDITS))
  else $error("fail credits above the hub's slots");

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

endmodule
