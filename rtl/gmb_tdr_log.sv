module gmb_tdr_log
  import gmb_pkg::*;
(
    input logic tck,
    input logic trst_n,
    input logic tap_tdr_reset,
    input logic tap_tdr_capture,
    input logic tap_tdr_shift,
    input logic tap_tdr_update,
    input logic tdr_select,
    input logic tdi,
    output logic tdr_tdo,
    input logic bridge_tdr_sys_up,
    input logic bridge_tdr_log_busy,
    input logic bridge_tdr_log_done,
    input gmb_acc_status_e bridge_tdr_status,
    input logic bridge_tdr_head_valid,
    input gmb_log_t bridge_tdr_head,
    input logic [CTRL_IDX_W-1:0] bridge_tdr_head_ctrl,
    output logic tdr_bridge_log_go,
    output logic tdr_bridge_log_pop,
    output logic [CTRL_IDX_W-1:0] tdr_bridge_log_ctrl,
    output logic [CTRL_IDX_W-1:0] tdr_bridge_log_sel
);

  localparam int unsigned LOG_IN_W = CTRL_IDX_W + 1;

  typedef struct packed {
    gmb_log_t entry;
    logic valid;
    gmb_acc_status_e status;
  } gmb_tdr_log_capture_t;

  localparam int unsigned LOG_TDR_W = $bits(gmb_tdr_log_capture_t);

  typedef struct packed {
    logic pop;
    logic [CTRL_IDX_W-1:0] ctrl;
  } gmb_tdr_log_update_t;

  gmb_tdr_log_capture_t capture_value;
  logic [LOG_TDR_W-1:0] shift_value;
  logic unused_shift_value;
  gmb_tdr_log_update_t update_value;
  logic [CTRL_IDX_W-1:0] sel_q;
  logic wait_q;
  gmb_acc_status_e status_q;
  logic captured_valid_q;
  logic busy;
  logic head_valid;

  gmb_tdr_shift #(
      .WIDTH(LOG_TDR_W)
  ) u_shift (
      .tck(tck),
      .trst_n(trst_n),
      .tap_tdr_reset(tap_tdr_reset),
      .tap_tdr_capture(tap_tdr_capture),
      .tap_tdr_shift(tap_tdr_shift),
      .tdr_select(tdr_select),
      .tdi(tdi),
      .tdr_capture_value(capture_value),
      .tdr_shift_value(shift_value),
      .tdr_tdo(tdr_tdo)
  );

  assign busy = !bridge_tdr_sys_up || wait_q || bridge_tdr_log_busy;
  assign head_valid = !busy && bridge_tdr_head_valid && (bridge_tdr_head_ctrl == sel_q);
  assign update_value = shift_value[LOG_IN_W-1:0];
  assign unused_shift_value = ^shift_value[LOG_TDR_W-1:LOG_IN_W];

  always_comb begin
    capture_value.status = busy ? ACC_BUSY : status_q;
    capture_value.valid  = head_valid;
    capture_value.entry  = head_valid ? bridge_tdr_head : '0;
  end

  // the pop applies only to the entry this scan shifted out. a scan that neither pops nor
  // changes the selection starts no transfer, so polling scans see the log path go idle.
  assign tdr_bridge_log_pop = update_value.pop && captured_valid_q && (update_value.ctrl == sel_q);
  assign tdr_bridge_log_go = tdr_select && tap_tdr_update && bridge_tdr_sys_up
      && (tdr_bridge_log_pop || update_value.ctrl != sel_q);
  assign tdr_bridge_log_ctrl = update_value.ctrl;
  assign tdr_bridge_log_sel = sel_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      captured_valid_q <= 1'b0;
    end else if (tap_tdr_reset) begin
      captured_valid_q <= 1'b0;
    end else if (tdr_select && tap_tdr_capture) begin
      captured_valid_q <= head_valid;
    end else if (tdr_select && tap_tdr_update) begin
      captured_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      sel_q <= '0;
    end else if (tap_tdr_reset) begin
      sel_q <= '0;
    end else if (tdr_select && tap_tdr_update) begin
      sel_q <= update_value.ctrl;
    end
  end

  // a transfer cut by rst_n ends ABORTED, as in REG_ACCESS
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      wait_q   <= 1'b0;
      status_q <= ACC_READY;
    end else if (tap_tdr_reset) begin
      wait_q   <= 1'b0;
      status_q <= ACC_READY;
    end else if (tdr_bridge_log_go) begin
      wait_q <= 1'b1;
    end else if (wait_q && bridge_tdr_log_done) begin
      wait_q   <= 1'b0;
      status_q <= bridge_tdr_status;
    end else if (wait_q && !bridge_tdr_log_busy) begin
      wait_q   <= 1'b0;
      status_q <= ACC_ABORTED;
    end
  end

endmodule
