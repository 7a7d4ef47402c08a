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
