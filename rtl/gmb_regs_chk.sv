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
    input logic regs_host_rsp_error,
    input logic [REG_DATA_W-1:0] regs_host_rsp_rdata,
    input logic exec_valid_q,
    input logic [2:0] area_valid_q,
    input logic [2:0] area_hit,
    input logic [2:0][REG_DATA_W-1:0] area_rdata,
    input logic repair_sel_write,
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
    input logic [CTRL_IDX_W-1:0] ecc_sel_q,
    input logic [CTRL_MAX-1:0] safety_clear_q,
    input logic [CTRL_MAX-1:0] ecc_clear_q,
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

  // every area executes the same access, at most one area decodes it, and an area that
  // does not hold the register read answers 0
  assert property (@(posedge clk) disable iff (!rst_n) area_valid_q == {3{exec_valid_q}});
  assert property (@(posedge clk) disable iff (!rst_n) exec_valid_q |-> $onehot0(area_hit));
  for (genvar area = 0; area < 3; area++) begin : g_area
    assert property (@(posedge clk) disable iff (!rst_n)
        exec_valid_q && !area_hit[area] |=> area_rdata[area] == '0);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_host_rsp_valid != '0) && regs_host_rsp_error |-> regs_host_rsp_rdata == '0);

  // a REPAIR_SEL write, which the hub sees at once, is never a failed access
  assert property (@(posedge clk) disable iff (!rst_n) exec_valid_q && repair_sel_write |-> fail == '0);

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
  assert property (@(posedge clk) disable iff (!rst_n) int'(ecc_sel_q) < NUM_CTRLS);
  if (NUM_CTRLS < CTRL_MAX) begin : g_absent
    assert property (@(posedge clk) disable iff (!rst_n) log_pop_q[CTRL_MAX-1:NUM_CTRLS] == '0);
    assert property (@(posedge clk) disable iff (!rst_n) safety_clear_q[CTRL_MAX-1:NUM_CTRLS] == '0);
    assert property (@(posedge clk) disable iff (!rst_n) ecc_clear_q[CTRL_MAX-1:NUM_CTRLS] == '0);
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
    .regs_host_rsp_error(regs_host_rsp_error),
    .regs_host_rsp_rdata(regs_host_rsp_rdata),
    .exec_valid_q(exec_valid_q),
    .area_valid_q({u_run_regs.exec_valid_q, u_log_regs.exec_valid_q, u_safety_regs.exec_valid_q}),
    .area_hit({run_regs_hit, log_regs_hit, safety_regs_hit}),
    .area_rdata({run_regs_rdata, log_regs_rdata, safety_regs_rdata}),
    .repair_sel_write(u_log_regs.write_repair_sel),
    .fail(fail),
    .start_q(regs_sched_cmd.start),
    .abort_q(regs_sched_cmd.run_abort),
    .prog_wr_valid_q(regs_ctrl_prog_wr.valid),
    .log_pop_q(regs_ctrl_log_pop),
    .ctrl_regs_log_head(ctrl_regs_log_head),
    .prog_sel_ctrl_q(regs_ctrl_prog_sel_ctrl),
    .log_sel_q(u_log_regs.log_sel_q),
    .fault_sel_q(regs_hub_fault_sel),
    .online_sel_q(regs_hub_online_sel),
    .ecc_sel_q(regs_hub_ecc_sel),
    .safety_clear_q(regs_safety_clear),
    .ecc_clear_q(regs_hub_ecc_clear),
    .online_enable_q(regs_online_cfg.enable),
    .sched_regs_status(sched_regs_status),
    .hub_regs_safety(hub_regs_safety)
);
