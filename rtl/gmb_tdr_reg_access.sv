module gmb_tdr_reg_access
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
    input logic bridge_tdr_reg_busy,
    input logic bridge_tdr_reg_done,
    input gmb_acc_status_e bridge_tdr_status,
    input logic [REG_DATA_W-1:0] bridge_tdr_rdata,
    output logic tdr_bridge_reg_go,
    output logic tdr_bridge_reg_write,
    output logic [REG_ADDR_W-1:0] tdr_bridge_reg_addr,
    output logic [REG_DATA_W-1:0] tdr_bridge_reg_wdata,
    output gmb_acc_status_e tdr_reg_status
);

  localparam int unsigned REG_ACCESS_W = 46;

  typedef struct packed {
    logic go;
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] data;
  } gmb_tdr_reg_access_t;

  gmb_tdr_reg_access_t shift_value;
  gmb_tdr_reg_access_t capture_value;
  logic wait_q;
  logic captured_busy_q;
  gmb_acc_status_e status_q;
  logic [REG_DATA_W-1:0] rdata_q;
  logic busy;
  logic go_update;
  logic go_cut;

  gmb_tdr_shift #(
      .WIDTH(REG_ACCESS_W)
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

  assign busy = !bridge_tdr_sys_up || wait_q || bridge_tdr_reg_busy;
  assign tdr_reg_status = busy ? ACC_BUSY : status_q;

  always_comb begin
    capture_value = '0;
    capture_value.data = rdata_q;
    capture_value.addr[1:0] = tdr_reg_status;
  end

  // the host reads a GO of a scan that captured BUSY as dropped, so it is dropped here too
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      captured_busy_q <= 1'b1;
    end else if (tap_tdr_reset) begin
      captured_busy_q <= 1'b1;
    end else if (tdr_select && tap_tdr_capture) begin
      captured_busy_q <= (tdr_reg_status == ACC_BUSY);
    end
  end

  assign go_update = tdr_select && tap_tdr_update && shift_value.go && !captured_busy_q;
  assign tdr_bridge_reg_go = go_update && !busy;
  assign go_cut = go_update && busy;
  assign tdr_bridge_reg_write = shift_value.write;
  assign tdr_bridge_reg_addr = shift_value.addr;
  assign tdr_bridge_reg_wdata = shift_value.data;

  // an access cut by rst_n ends ABORTED. one in flight is answered aborted by the bridge, one
  // still queued leaves the bridge with no answer, and a GO whose scan captured no BUSY but
  // that meets the reset at Update-DR is never queued.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      wait_q   <= 1'b0;
      status_q <= ACC_READY;
      rdata_q  <= '0;
    end else if (tap_tdr_reset) begin
      wait_q   <= 1'b0;
      status_q <= ACC_READY;
      rdata_q  <= '0;
    end else if (wait_q && bridge_tdr_reg_done) begin
      wait_q   <= 1'b0;
      status_q <= bridge_tdr_status;
      rdata_q  <= bridge_tdr_rdata;
    end else if (wait_q && !bridge_tdr_reg_busy) begin
      wait_q   <= 1'b0;
      status_q <= ACC_ABORTED;
      rdata_q  <= '0;
    end else if (tdr_bridge_reg_go) begin
      wait_q <= 1'b1;
    end else if (go_cut) begin
      status_q <= ACC_ABORTED;
      rdata_q  <= '0;
    end
  end

endmodule
