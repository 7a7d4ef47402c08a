module gmb_tck_bridge_chk #(
    parameter int unsigned REQ_W  = 1,
    parameter int unsigned RSP_W  = 1,
    parameter int unsigned HOST_W = 1
) (
    input logic tck,
    input logic trst_n,
    input logic clk,
    input logic rst_n,
    input logic tck_sys_req_q,
    input logic [REQ_W-1:0] tck_sys_req_data,
    input logic tck_ack_sync,
    input logic tck_sys_rst_n,
    input logic tck_in_flight,
    input logic tck_issue,
    input logic tck_access_issue,
    input logic tck_access_complete,
    input logic tck_rsp_aborted,
    input logic bridge_tdr_sys_up,
    input logic bridge_tdr_reg_busy,
    input logic bridge_tdr_reg_done,
    input logic bridge_tdr_log_busy,
    input logic bridge_tdr_log_done,
    input logic sys_tck_ack_q,
    input logic [RSP_W-1:0] sys_tck_rsp_q,
    input logic sys_req_sync,
    input logic sys_take,
    input logic bridge_regs_valid,
    input logic regs_bridge_ready,
    input logic [HOST_W-1:0] host_request
);

  // skip the first edge after a reset, where $past still holds pre-reset values
  logic tck_live_q;
  logic sys_live_q;
  logic sys_taken_q;
  logic tck_cut_q;
  logic tck_cut;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_live_q <= 1'b0;
    end else begin
      tck_live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_live_q <= 1'b0;
    end else begin
      sys_live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_taken_q <= 1'b0;
    end else if (sys_take) begin
      sys_taken_q <= 1'b1;
    end else if (sys_tck_ack_q) begin
      sys_taken_q <= 1'b0;
    end
  end

  // in flight at a tck edge that saw the system side in reset
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_cut_q <= 1'b0;
    end else if (tck_issue) begin
      tck_cut_q <= 1'b0;
    end else if (tck_in_flight && !tck_sys_rst_n) begin
      tck_cut_q <= 1'b1;
    end
  end

  assign tck_cut = tck_cut_q || !tck_sys_rst_n;

  // four-phase order, tck side
  assert property (@(posedge tck) disable iff (!trst_n) tck_live_q && $rose(
      tck_sys_req_q
  ) |-> !$past(
      tck_ack_sync
  ));
  assert property (@(posedge tck) disable iff (!trst_n) tck_live_q && $fell(
      tck_sys_req_q
  ) |-> $past(
      tck_ack_sync
  ));
  assert property (@(posedge tck) disable iff (!trst_n) tck_live_q && tck_sys_req_q && $past(
      tck_sys_req_q
  ) |-> $stable(
      tck_sys_req_data
  ));

  // four-phase order, clk side. a taken request is acknowledged even when trst_n has
  // dropped it on the tck side meanwhile, and the request is then low at the rising ack.
  assert property (@(posedge clk) disable iff (!rst_n) sys_take |-> !sys_tck_ack_q && !sys_taken_q);
  assert property (@(posedge clk) disable iff (!rst_n) sys_live_q && $rose(
      sys_tck_ack_q
  ) |-> $past(
      sys_taken_q || sys_req_sync
  ));
  assert property (@(posedge clk) disable iff (!rst_n) sys_live_q && $fell(
      sys_tck_ack_q
  ) |-> !$past(
      sys_req_sync
  ));
  assert property (@(posedge clk) disable iff (!rst_n) sys_live_q && sys_tck_ack_q && $past(
      sys_tck_ack_q
  ) |-> $stable(
      sys_tck_rsp_q
  ));

  // after rst_n, accesses wait for the system side to answer once, so the clk side answers
  // aborted exactly the register and log transfers that the reset cut
  assert property (@(posedge tck) disable iff (!trst_n) tck_access_issue |-> bridge_tdr_sys_up);
  assert property (@(posedge tck) disable iff (!trst_n)
      tck_access_complete |-> tck_rsp_aborted == tck_cut);

  // a TDR transfer leaves the bridge without a done only in rst_n
  assert property (@(posedge tck) disable iff (!trst_n) tck_live_q && $fell(
      bridge_tdr_reg_busy
  ) |-> $past(
      bridge_tdr_reg_done || !tck_sys_rst_n
  ));
  assert property (@(posedge tck) disable iff (!trst_n) tck_live_q && $fell(
      bridge_tdr_log_busy
  ) |-> $past(
      bridge_tdr_log_done || !tck_sys_rst_n
  ));

  // register request held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      bridge_regs_valid && !regs_bridge_ready |=> bridge_regs_valid && $stable(
      host_request
  ));

endmodule

bind gmb_tck_bridge gmb_tck_bridge_chk #(
    .REQ_W ($bits(tck_sys_req_data)),
    .RSP_W ($bits(sys_tck_rsp_q)),
    .HOST_W(1 + REG_ADDR_W + REG_DATA_W + 1 + CTRL_IDX_W)
) u_bridge_chk (
    .tck(tck),
    .trst_n(trst_n),
    .clk(clk),
    .rst_n(rst_n),
    .tck_sys_req_q(tck_sys_req_q),
    .tck_sys_req_data(tck_sys_req_data),
    .tck_ack_sync(tck_ack_sync),
    .tck_sys_rst_n(tck_sys_rst_n),
    .tck_in_flight(tck_state_q == TCK_BUSY),
    .tck_issue(tck_issue),
    .tck_access_issue(tck_issue && tck_owner_next != OWNER_REFRESH),
    .tck_access_complete(tck_complete && tck_owner_q != OWNER_REFRESH),
    .tck_rsp_aborted(bridge_tdr_status == ACC_ABORTED),
    .bridge_tdr_sys_up(bridge_tdr_sys_up),
    .bridge_tdr_reg_busy(bridge_tdr_reg_busy),
    .bridge_tdr_reg_done(bridge_tdr_reg_done),
    .bridge_tdr_log_busy(bridge_tdr_log_busy),
    .bridge_tdr_log_done(bridge_tdr_log_done),
    .sys_tck_ack_q(sys_tck_ack_q),
    .sys_tck_rsp_q(sys_tck_rsp_q),
    .sys_req_sync(sys_req_sync),
    .sys_take(sys_take),
    .bridge_regs_valid(bridge_regs_valid),
    .regs_bridge_ready(regs_bridge_ready),
    .host_request({
      bridge_regs_write,
      bridge_regs_addr,
      bridge_regs_wdata,
      bridge_regs_log_pop,
      bridge_regs_log_ctrl
    })
);
