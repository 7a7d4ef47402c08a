module gmb_tck_bridge_fv
  import gmb_pkg::*;
#(
    parameter int unsigned SNAPSHOT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic tck,
    input logic trst_n,
    input logic tdr_bridge_reg_go,
    input logic tdr_bridge_reg_write,
    input logic [REG_ADDR_W-1:0] tdr_bridge_reg_addr,
    input logic [REG_DATA_W-1:0] tdr_bridge_reg_wdata,
    input logic tdr_bridge_log_go,
    input logic tdr_bridge_log_pop,
    input logic [CTRL_IDX_W-1:0] tdr_bridge_log_ctrl,
    input logic [CTRL_IDX_W-1:0] tdr_bridge_log_sel,
    input logic regs_bridge_ready,
    input logic regs_bridge_rsp_valid,
    input logic regs_bridge_rsp_error,
    input logic [REG_DATA_W-1:0] regs_bridge_rsp_rdata,
    input logic access_bridge_log_valid,
    input gmb_log_t access_bridge_log_entry,
    input logic [SNAPSHOT_W-1:0] access_bridge_snapshot
);

  // held response: abort flag or status, read data, snapshot, head valid, head, controller
  localparam int unsigned RSP_W = 2 + REG_DATA_W + SNAPSHOT_W + 1 + $bits(gmb_log_t) + CTRL_IDX_W;
  localparam int unsigned OUT_W = 7 + REG_DATA_W + SNAPSHOT_W + 2 + $bits(gmb_log_t) + CTRL_IDX_W;
  localparam int unsigned TAKE_W = 3 + 2 + 1 + 1 + REG_DATA_W;
  localparam int unsigned PAST_W = 8 + RSP_W + OUT_W;

  logic bridge_tdr_sys_up;
  logic bridge_tdr_reg_busy;
  logic bridge_tdr_log_busy;
  logic bridge_tdr_reg_done;
  logic bridge_tdr_log_done;
  gmb_acc_status_e bridge_tdr_status;
  logic [REG_DATA_W-1:0] bridge_tdr_rdata;
  logic [SNAPSHOT_W-1:0] bridge_tdr_snapshot;
  logic bridge_tdr_snapshot_valid;
  logic bridge_tdr_head_valid;
  gmb_log_t bridge_tdr_head;
  logic [CTRL_IDX_W-1:0] bridge_tdr_head_ctrl;
  logic bridge_regs_valid;
  logic bridge_regs_write;
  logic [REG_ADDR_W-1:0] bridge_regs_addr;
  logic [REG_DATA_W-1:0] bridge_regs_wdata;
  logic bridge_regs_log_pop;
  logic [CTRL_IDX_W-1:0] bridge_regs_log_ctrl;
  logic [CTRL_IDX_W-1:0] bridge_access_log_ctrl;

  gmb_tck_bridge #(
      .SNAPSHOT_W(SNAPSHOT_W)
  ) u_bridge (
      .tck(tck),
      .trst_n(trst_n),
      .tdr_bridge_reg_go(tdr_bridge_reg_go),
      .tdr_bridge_reg_write(tdr_bridge_reg_write),
      .tdr_bridge_reg_addr(tdr_bridge_reg_addr),
      .tdr_bridge_reg_wdata(tdr_bridge_reg_wdata),
      .tdr_bridge_log_go(tdr_bridge_log_go),
      .tdr_bridge_log_pop(tdr_bridge_log_pop),
      .tdr_bridge_log_ctrl(tdr_bridge_log_ctrl),
      .tdr_bridge_log_sel(tdr_bridge_log_sel),
      .bridge_tdr_sys_up(bridge_tdr_sys_up),
      .bridge_tdr_reg_busy(bridge_tdr_reg_busy),
      .bridge_tdr_log_busy(bridge_tdr_log_busy),
      .bridge_tdr_reg_done(bridge_tdr_reg_done),
      .bridge_tdr_log_done(bridge_tdr_log_done),
      .bridge_tdr_status(bridge_tdr_status),
      .bridge_tdr_rdata(bridge_tdr_rdata),
      .bridge_tdr_snapshot(bridge_tdr_snapshot),
      .bridge_tdr_snapshot_valid(bridge_tdr_snapshot_valid),
      .bridge_tdr_head_valid(bridge_tdr_head_valid),
      .bridge_tdr_head(bridge_tdr_head),
      .bridge_tdr_head_ctrl(bridge_tdr_head_ctrl),
      .clk(clk),
      .rst_n(rst_n),
      .bridge_regs_valid(bridge_regs_valid),
      .regs_bridge_ready(regs_bridge_ready),
      .bridge_regs_write(bridge_regs_write),
      .bridge_regs_addr(bridge_regs_addr),
      .bridge_regs_wdata(bridge_regs_wdata),
      .bridge_regs_log_pop(bridge_regs_log_pop),
      .bridge_regs_log_ctrl(bridge_regs_log_ctrl),
      .regs_bridge_rsp_valid(regs_bridge_rsp_valid),
      .regs_bridge_rsp_error(regs_bridge_rsp_error),
      .regs_bridge_rsp_rdata(regs_bridge_rsp_rdata),
      .bridge_access_log_ctrl(bridge_access_log_ctrl),
      .access_bridge_log_valid(access_bridge_log_valid),
      .access_bridge_log_entry(access_bridge_log_entry),
      .access_bridge_snapshot(access_bridge_snapshot)
  );

  // what the other domain samples: the held response for the tck side, and every bridge
  // output that a TDR flop or the tck side's own decisions read
  logic [ RSP_W-1:0] rsp_view;
  logic [ OUT_W-1:0] out_view;
  logic [TAKE_W-1:0] take_view;

  assign rsp_view = {u_bridge.sys_tck_abort_q, u_bridge.sys_tck_rsp_q};
  assign out_view = {
    bridge_tdr_sys_up,
    bridge_tdr_reg_busy,
    bridge_tdr_log_busy,
    bridge_tdr_reg_done,
    bridge_tdr_log_done,
    bridge_tdr_status,
    bridge_tdr_rdata,
    bridge_tdr_snapshot,
    bridge_tdr_snapshot_valid,
    bridge_tdr_head_valid,
    bridge_tdr_head,
    bridge_tdr_head_ctrl,
    u_bridge.tck_issue
  };
  assign take_view = {
    u_bridge.sys_state_q,
    u_bridge.sys_wait_q,
    u_bridge.sys_tck_ack_q,
    u_bridge.sys_error_q,
    u_bridge.sys_rdata_q
  };

  // values of the previous global step
  logic first;
  logic take_seen;
  logic [PAST_W-1:0] now_view;
  logic [PAST_W-1:0] past_view;
  logic past_clk;
  logic past_tck;
  logic past_rst_n;
  logic past_trst_n;
  logic past_take;
  logic past_complete;
  logic past_take_seen;
  logic past_sample;
  logic [RSP_W-1:0] past_rsp;
  logic [OUT_W-1:0] past_out;

  gmb_fv_first u_first (.q(first));

  assign now_view = {
    clk,
    tck,
    rst_n,
    trst_n,
    u_bridge.sys_take,
    u_bridge.sys_sample,
    u_bridge.tck_complete,
    take_seen,
    rsp_view,
    out_view
  };

  for (genvar index = 0; index < PAST_W; index++) begin : g_past
    gmb_fv_past u_past (
        .d(now_view[index]),
        .q(past_view[index])
    );
  end

  assign {
    past_clk,
    past_tck,
    past_rst_n,
    past_trst_n,
    past_take,
    past_sample,
    past_complete,
    past_take_seen,
    past_rsp,
    past_out
  } = past_view;

  logic clk_rise;
  logic tck_rise;
  logic rst_fall;
  logic trst_fall;
  logic [RSP_W-1:0] rsp_change;

  assign clk_rise   = !past_clk && clk;
  assign tck_rise   = !past_tck && tck;
  assign rst_fall   = past_rst_n && !rst_n;
  assign trst_fall  = past_trst_n && !trst_n;
  assign rsp_change = rsp_view ^ past_rsp;

  // environment: both resets in the first step, then free. rst_n is released between clk
  // edges, as by the chip's reset synchronizer.
  always_comb begin
    if (first) begin
      assume (!rst_n);
      assume (!trst_n);
    end
    if (!first && !past_rst_n && rst_n) assume (!clk_rise);
  end

  // an rst_n fall changes at most the abort flag, which it sets. a clk edge that loads the
  // response in the same step is a clocked change and is left out.
  always_comb begin
    if (!first && rst_fall && !(clk_rise && past_sample)) begin
      assert ((rsp_change & (rsp_change - 1'b1)) == '0);
      assert (rsp_change == '0 || (rsp_change == {1'b1, {(RSP_W - 1) {1'b0}}} && rsp_view[RSP_W-1]));
    end
  end

  // the tck side copies the response bit for bit at the completing edge, and its outputs read
  // an aborted copy as ABORTED with no data and no head
  always_comb begin
    if (!first && tck_rise && trst_n && past_complete) begin
      assert ({u_bridge.tck_rsp_abort_q, u_bridge.tck_rsp_q} == past_rsp);
    end
    if (u_bridge.tck_done && u_bridge.tck_rsp_abort_q) begin
      assert (bridge_tdr_status == ACC_ABORTED);
      assert (bridge_tdr_rdata == '0);
    end
    if (u_bridge.tck_done && !u_bridge.tck_rsp_abort_q) begin
      assert (bridge_tdr_status == (u_bridge.tck_rsp_q.error ? ACC_ERROR : ACC_READY));
      assert (bridge_tdr_rdata == u_bridge.tck_rsp_q.rdata);
    end
  end

  // every bridge output that tck flops read, and the tck side's issue, change only at a
  // rising tck edge or with trst_n, never with rst_n between edges
  always_comb begin
    if (!first && !tck_rise && !trst_fall && trst_n) begin
      assert (out_view == past_out);
    end
  end

  // the clk edge that takes a request leaves the held response alone and sets every other clk
  // register but the request copy to the same value whatever the request. the first take
  // fixes that value.
  logic [TAKE_W-1:0] take_const;

  for (genvar index = 0; index < TAKE_W; index++) begin : g_take_const
    gmb_fv_const u_const (.q(take_const[index]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_seen <= 1'b0;
    end else if (u_bridge.sys_take) begin
      take_seen <= 1'b1;
    end
  end

  always_comb begin
    if (!first && clk_rise && rst_n && past_take) begin
      assert (rsp_view == past_rsp);
      if (!past_take_seen)
        assume (take_view == take_const);
        else assert (take_view == take_const);
    end
  end

  // the register block sees an access only with the kind of the request copy
  always_comb begin
    if (bridge_regs_valid) begin
      assert (u_bridge.sys_req_q.kind != 2'b00);
      assert (bridge_regs_log_pop == (u_bridge.sys_req_q.kind == 2'b10));
    end
  end

  // reachable states
  always_comb begin
    if (!first) begin
      cover (rst_fall && rsp_change != '0);
      cover (bridge_tdr_reg_done && bridge_tdr_status == ACC_ABORTED);
      cover (bridge_tdr_reg_done && bridge_tdr_status == ACC_READY);
      cover (bridge_tdr_log_done && bridge_tdr_head_valid);
      cover (bridge_regs_valid && regs_bridge_ready && bridge_regs_log_pop);
      cover (clk_rise && past_take && take_seen);
    end
  end

endmodule
