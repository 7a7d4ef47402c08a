module gmb_tck_bridge_chk #(
    parameter int unsigned REQ_W  = 1,
    parameter int unsigned RSP_W  = 1,
    parameter int unsigned HOST_W = 1,
    parameter int unsigned DATA_W = 1
) (
    input logic tck,
    input logic trst_n,
    input logic clk,
    input logic rst_n,
    input logic tck_sys_req_q,
    input logic [REQ_W-1:0] tck_sys_req_data,
    input logic tck_ack_sync,
    input logic tck_sys_rst_n,
    input logic tck_sys_up,
    input logic tck_in_flight,
    input logic tck_complete,
    input logic tck_done,
    input logic tck_issue,
    input logic tck_access_issue,
    input logic tck_access_complete,
    input logic tck_rsp_aborted,
    input logic tck_rsp_errored,
    input logic [RSP_W-1:0] tck_rsp_copy,
    input logic [DATA_W-1:0] bridge_tdr_rdata,
    input logic bridge_tdr_head_valid,
    input logic bridge_tdr_sys_up,
    input logic bridge_tdr_reg_busy,
    input logic bridge_tdr_reg_done,
    input logic bridge_tdr_log_busy,
    input logic bridge_tdr_log_done,
    input logic sys_tck_ack_q,
    input logic [RSP_W-1:0] sys_tck_rsp_q,
    input logic sys_sample,
    input logic sys_req_sync,
    input logic sys_take,
    input logic sys_decide,
    input logic sys_idle,
    input logic [1:0] sys_req_kind,
    input logic bridge_regs_log_pop,
    input logic bridge_regs_valid,
    input logic regs_bridge_ready,
    input logic [HOST_W-1:0] host_request
);

  // skip the first edge after a reset, where $past still holds pre-reset values
  logic tck_live_q;
  logic sys_live_q;
  logic sys_taken_q;
  logic tck_cut_q;
  logic sys_rsp_seen_q;
  logic tck_fall_valid_q;
  logic [DATA_W+3:0] tck_fall_view_q;
  logic [DATA_W+3:0] tck_view;
  logic [RSP_W-2:0] sys_rsp_body;
  logic tck_rsp_copy_abort;
  logic tck_rsp_copy_error;
  logic [DATA_W-1:0] tck_rsp_copy_rdata;

  // the abort flag leads both copies of the response, then the error flag and the read data
  assign sys_rsp_body = sys_tck_rsp_q[RSP_W-2:0];
  assign tck_rsp_copy_abort = tck_rsp_copy[RSP_W-1];
  assign tck_rsp_copy_error = tck_rsp_copy[RSP_W-2];
  assign tck_rsp_copy_rdata = tck_rsp_copy[RSP_W-3-:DATA_W];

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

  // in flight at a tck edge that saw the system side in reset, the completing edge included
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_cut_q <= 1'b0;
    end else if (tck_issue) begin
      tck_cut_q <= 1'b0;
    end else if (tck_in_flight && !tck_sys_rst_n) begin
      tck_cut_q <= 1'b1;
    end
  end

  // no reset, so that a response sampled before rst_n is still compared after it. the
  // initial value keeps a random start-up value of the unreset response out of the check.
  initial sys_rsp_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (sys_sample) begin
      sys_rsp_seen_q <= 1'b1;
    end
  end

  // tck-side view of the system reset and of the response, which must not move between tck edges
  assign tck_view = {
    tck_sys_up, tck_issue, tck_rsp_aborted, tck_rsp_errored, bridge_tdr_head_valid, bridge_tdr_rdata
  };

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_fall_valid_q <= 1'b0;
      tck_fall_view_q  <= '0;
    end else begin
      tck_fall_valid_q <= tck_live_q;
      tck_fall_view_q  <= tck_view;
    end
  end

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
      tck_access_complete |-> tck_rsp_aborted == tck_cut_q);

  // a TDR transfer leaves the bridge without a done only in rst_n
  assert property (@(posedge tck) disable iff (!trst_n) tck_live_q && $fell(
      bridge_tdr_reg_busy
  ) |-> $past(
      bridge_tdr_reg_done || !tck_sys_up
  ));
  assert property (@(posedge tck) disable iff (!trst_n) tck_live_q && $fell(
      bridge_tdr_log_busy
  ) |-> $past(
      bridge_tdr_log_done || !tck_sys_up
  ));

  // rst_n changes only the abort flag of the held response, and the tck side copies the
  // response bit for bit at the completion and reads an aborted copy as ABORTED with no data
  assert property (@(posedge clk) sys_rsp_seen_q && !$past(sys_sample) |-> $stable(sys_rsp_body));
  assert property (@(posedge tck) disable iff (!trst_n) tck_live_q && $past(
      tck_complete
  ) |-> tck_rsp_copy == $past(
      sys_tck_rsp_q
  ));
  assert property (@(posedge tck) disable iff (!trst_n)
      tck_done && tck_rsp_copy_abort |-> tck_rsp_aborted && bridge_tdr_rdata == '0);
  assert property (@(posedge tck) disable iff (!trst_n) tck_live_q && $past(
      tck_done && tck_rsp_copy_abort
  ) |-> !bridge_tdr_head_valid);
  assert property (@(posedge tck) disable iff (!trst_n)
      tck_done && !tck_rsp_copy_abort |-> !tck_rsp_aborted && tck_rsp_errored == tck_rsp_copy_error
      && bridge_tdr_rdata == tck_rsp_copy_rdata);

  // the system reset reaches the tck side's decisions and outputs at rising tck edges only
  assert property (@(posedge tck) disable iff (!trst_n) tck_fall_valid_q |-> tck_view == tck_fall_view_q);

  // the edge that takes a request decides nothing from it. the request copy decides in the
  // next cycle, and the register block sees only the kind held there.
  assert property (@(posedge clk) disable iff (!rst_n) sys_take |=> sys_decide && !bridge_regs_valid
      && !sys_tck_ack_q && $stable(
      sys_tck_rsp_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      bridge_regs_valid |-> sys_req_kind != 2'b00 && bridge_regs_log_pop == (sys_req_kind == 2'b10));

  // register request held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      bridge_regs_valid && !regs_bridge_ready |=> bridge_regs_valid && $stable(
      host_request
  ));

endmodule

bind gmb_tck_bridge gmb_tck_bridge_chk #(
    .REQ_W ($bits(tck_sys_req_data)),
    .RSP_W (1 + $bits(sys_tck_rsp_q)),
    .HOST_W(1 + REG_ADDR_W + REG_DATA_W + 1 + CTRL_IDX_W),
    .DATA_W(REG_DATA_W)
) u_bridge_chk (
    .tck(tck),
    .trst_n(trst_n),
    .clk(clk),
    .rst_n(rst_n),
    .tck_sys_req_q(tck_sys_req_q),
    .tck_sys_req_data(tck_sys_req_data),
    .tck_ack_sync(tck_ack_sync),
    .tck_sys_rst_n(tck_sys_rst_n),
    .tck_sys_up(tck_sys_up_q),
    .tck_in_flight(tck_state_q == TCK_BUSY),
    .tck_complete(tck_complete),
    .tck_done(tck_done),
    .tck_issue(tck_issue),
    .tck_access_issue(tck_issue && tck_owner_next != OWNER_REFRESH),
    .tck_access_complete(tck_done && tck_owner_q != OWNER_REFRESH),
    .tck_rsp_aborted(bridge_tdr_status == ACC_ABORTED),
    .tck_rsp_errored(bridge_tdr_status == ACC_ERROR),
    .tck_rsp_copy({tck_rsp_abort_q, tck_rsp_q}),
    .bridge_tdr_rdata(bridge_tdr_rdata),
    .bridge_tdr_head_valid(bridge_tdr_head_valid),
    .bridge_tdr_sys_up(bridge_tdr_sys_up),
    .bridge_tdr_reg_busy(bridge_tdr_reg_busy),
    .bridge_tdr_reg_done(bridge_tdr_reg_done),
    .bridge_tdr_log_busy(bridge_tdr_log_busy),
    .bridge_tdr_log_done(bridge_tdr_log_done),
    .sys_tck_ack_q(sys_tck_ack_q),
    .sys_tck_rsp_q({sys_tck_abort_q, sys_tck_rsp_q}),
    .sys_sample(sys_sample),
    .sys_req_sync(sys_req_sync),
    .sys_take(sys_take),
    .sys_decide(sys_state_q == SYS_DECIDE),
    .sys_idle(sys_state_q == SYS_IDLE),
    .sys_req_kind(sys_req_q.kind),
    .bridge_regs_log_pop(bridge_regs_log_pop),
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
