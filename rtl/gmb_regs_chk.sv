module gmb_regs_chk
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_CTRLS = CTRL_MAX,
    parameter int unsigned HOSTS = 1,
    parameter int unsigned ERR_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [HOSTS-1:0] host_regs_valid,
    input logic [HOSTS-1:0] regs_host_ready,
    input logic [HOSTS-1:0] regs_host_rsp_valid,
    input logic exec_valid_q,
    input logic exec_write_q,
    input logic exec_log_pop_q,
    input logic [REG_ADDR_W-1:0] exec_addr_q,
    input logic exec_repair_sel_write_q,
    input logic [ERR_W-1:0] fail,
    input logic start_q,
    input logic abort_q,
    input logic prog_wr_valid_q,
    input logic [CTRL_MAX-1:0] log_pop_q,
    input gmb_log_head_t [CTRL_MAX-1:0] ctrl_regs_log_head,
    input logic [CTRL_IDX_W-1:0] prog_sel_ctrl_q,
    input logic [CTRL_IDX_W-1:0] log_sel_q,
    input logic [CTRL_IDX_W-1:0] fault_sel_q,
    input logic [CTRL_IDX_W-1:0] online_sel_q,
    input logic [CTRL_MAX-1:0] safety_clear_q,
    input logic [CTRL_MAX-1:0] online_enable_q,
    input gmb_run_status_t sched_regs_status,
    input gmb_safety_status_t hub_regs_safety
);

  logic effect;

  assign effect = start_q || abort_q || prog_wr_valid_q || (log_pop_q != '0);

  // one side effect per access, from the access executed in the cycle before
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {start_q, abort_q, prog_wr_valid_q, log_pop_q}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) effect |-> $past(exec_valid_q));
  assert property (@(posedge clk) disable iff (!rst_n) effect |=> !effect);

  // the early decode of a REPAIR_SEL write agrees with the register decode
  assert property (@(posedge clk) disable iff (!rst_n)
      (exec_valid_q && exec_repair_sel_write_q) == (exec_valid_q && exec_write_q &&
      !exec_log_pop_q && (exec_addr_q == REG_REPAIR_SEL) && (fail == '0)));

  // a pop only removes a valid head
  for (genvar ctrl = 0; ctrl < CTRL_MAX; ctrl++) begin : g_pop
    assert property (@(posedge clk) disable iff (!rst_n) log_pop_q[ctrl] |-> $past(
        ctrl_regs_log_head[ctrl].valid
    ));
  end

  // selects name built controllers only, and absent controllers show no bit
  assert property (@(posedge clk) disable iff (!rst_n) int'(prog_sel_ctrl_q) < NUM_CTRLS);
  assert property (@(posedge clk) disable iff (!rst_n) int'(log_sel_q) < NUM_CTRLS);
  assert property (@(posedge clk) disable iff (!rst_n) int'(fault_sel_q) < NUM_CTRLS);
  assert property (@(posedge clk) disable iff (!rst_n) int'(online_sel_q) < NUM_CTRLS);
  if (NUM_CTRLS < CTRL_MAX) begin : g_absent
    assert property (@(posedge clk) disable iff (!rst_n) log_pop_q[CTRL_MAX-1:NUM_CTRLS] == '0);
    assert property (@(posedge clk) disable iff (!rst_n) safety_clear_q[CTRL_MAX-1:NUM_CTRLS] == '0);
    assert property (@(posedge clk) disable iff (!rst_n) online_enable_q[CTRL_MAX-1:NUM_CTRLS] == '0);
    assert property (@(posedge clk) disable iff (!rst_n) ({
        sched_regs_status.ctrl_busy[CTRL_MAX-1:NUM_CTRLS],
        sched_regs_status.ctrl_done[CTRL_MAX-1:NUM_CTRLS],
        sched_regs_status.ctrl_pass[CTRL_MAX-1:NUM_CTRLS],
        hub_regs_safety.safety_error[CTRL_MAX-1:NUM_CTRLS],
        hub_regs_safety.powerup_done[CTRL_MAX-1:NUM_CTRLS],
        hub_regs_safety.powerup_pass[CTRL_MAX-1:NUM_CTRLS]
    } == '0));
  end

  // one grant per cycle and one response per accepted access, two cycles later
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(regs_host_ready & host_regs_valid));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(regs_host_rsp_valid));
  for (genvar host = 0; host < HOSTS; host++) begin : g_host
    assert property (@(posedge clk) disable iff (!rst_n)
        host_regs_valid[host] && regs_host_ready[host] |-> ##2 regs_host_rsp_valid[host]);
    assert property (@(posedge clk) disable iff (!rst_n) regs_host_rsp_valid[host] |-> $past(
        host_regs_valid[host] && regs_host_ready[host], 2
    ));
  end

endmodule

bind gmb_regs gmb_regs_chk #(
    .NUM_CTRLS(NUM_CTRLS),
    .HOSTS(HOSTS),
    .ERR_W(ERR_W)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .host_regs_valid(host_regs_valid),
    .regs_host_ready(regs_host_ready),
    .regs_host_rsp_valid(regs_host_rsp_valid),
    .exec_valid_q(exec_valid_q),
    .exec_write_q(exec_write_q),
    .exec_log_pop_q(exec_log_pop_q),
    .exec_addr_q(exec_addr_q),
    .exec_repair_sel_write_q(exec_repair_sel_write_q),
    .fail(fail),
    .start_q(start_q),
    .abort_q(abort_q),
    .prog_wr_valid_q(prog_wr_valid_q),
    .log_pop_q(log_pop_q),
    .ctrl_regs_log_head(ctrl_regs_log_head),
    .prog_sel_ctrl_q(prog_sel_ctrl_q),
    .log_sel_q(log_sel_q),
    .fault_sel_q(fault_sel_q),
    .online_sel_q(online_sel_q),
    .safety_clear_q(safety_clear_q),
    .online_enable_q(online_cfg_q.enable),
    .sched_regs_status(sched_regs_status),
    .hub_regs_safety(hub_regs_safety)
);
