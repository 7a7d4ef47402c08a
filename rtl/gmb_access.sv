module gmb_access
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter int unsigned NUM_CTRLS = 1,
    parameter int unsigned LOG_DEPTH = 64,
    parameter int unsigned LINK_STAGES = 1,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = 16'hFFFF,
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT,
    parameter bit SAFETY = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic tck,
    input logic tms,
    input logic tdi,
    input logic trst_n,
    output logic tdo,
    output logic tdo_en,
    output gmb_run_cmd_t access_sched_cmd,
    input gmb_run_status_t sched_access_status,
    output gmb_prog_wr_t access_ctrl_prog_wr,
    output logic [CTRL_IDX_W-1:0] access_ctrl_prog_sel_ctrl,
    output logic [PROG_IDX_W-1:0] access_ctrl_prog_sel_index,
    input logic [PROG_WORD_W-1:0] ctrl_access_prog_rdata,
    output logic [CTRL_MAX-1:0] access_ctrl_log_pop,
    input gmb_log_head_t [CTRL_MAX-1:0] ctrl_access_log_head,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [REG_ADDR_W-1:0] paddr,
    input logic [REG_DATA_W-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic pready,
    output logic [REG_DATA_W-1:0] prdata,
    output logic pslverr,

    output logic [MACRO_IDX_W-1:0] access_hub_repair_sel,
    input gmb_repair_view_t hub_access_repair_view,
    input logic [MACRO_MAX-1:0] hub_access_unrepairable,
    output gmb_fuse_cmd_e access_fuse_cmd,
    input gmb_fuse_status_t fuse_access_status,
    output gmb_online_cfg_t access_online_cfg,
    output logic [CTRL_MAX-1:0] access_safety_clear,
    output logic [CTRL_IDX_W-1:0] access_hub_fault_sel,
    input gmb_fault_rec_t hub_access_fault,
    input gmb_safety_status_t hub_access_safety,
    output logic [CTRL_IDX_W-1:0] access_hub_online_sel,
    input gmb_online_status_t hub_access_online,
    output logic [CTRL_IDX_W-1:0] access_hub_ecc_sel,
    output logic [CTRL_MAX-1:0] access_hub_ecc_clear,
    input gmb_ecc_record_t hub_access_ecc,
    input logic hub_access_powerup_due
);

  localparam int unsigned HOSTS = SAFETY ? 2 : 1;
  localparam int unsigned BRIDGE_HOST = HOSTS - 1;

  localparam int unsigned IDCODE_W = 32;
  localparam int unsigned STATUS_W = 32;
  localparam int unsigned SNAPSHOT_W = 27;

  typedef struct packed {
    logic valid;
    logic reserved_30;
    gmb_acc_status_e status;
    logic reserved_27;
    logic [SNAPSHOT_W-1:0] snapshot;
  } gmb_tdr_status_t;

  // TAP
  logic [IR_W-1:0] tap_tdr_ir;
  logic tap_tdr_reset;
  logic tap_tdr_capture;
  logic tap_tdr_shift;
  logic tap_tdr_update;
  logic tdr_tap_tdo;

  // TDRs
  logic select_idcode;
  logic select_reg_access;
  logic select_status;
  logic select_log;
  logic select_bypass;
  logic idcode_tdo;
  logic bypass_tdo;
  logic reg_access_tdo;
  logic status_tdo;
  logic log_tdo;
  gmb_tdr_status_t status_capture_value;
  gmb_acc_status_e tdr_reg_status;
  logic [IDCODE_W-1:0] unused_idcode_value;
  logic unused_bypass_value;
  logic [STATUS_W-1:0] unused_status_value;

  // TDRs to bridge
  logic tdr_bridge_reg_go;
  logic tdr_bridge_reg_write;
  logic [REG_ADDR_W-1:0] tdr_bridge_reg_addr;
  logic [REG_DATA_W-1:0] tdr_bridge_reg_wdata;
  logic tdr_bridge_log_go;
  logic tdr_bridge_log_pop;
  logic [CTRL_IDX_W-1:0] tdr_bridge_log_ctrl;
  logic [CTRL_IDX_W-1:0] tdr_bridge_log_sel;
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

  // bridge to register block
  logic bridge_regs_valid;
  logic regs_bridge_ready;
  logic bridge_regs_write;
  logic [REG_ADDR_W-1:0] bridge_regs_addr;
  logic [REG_DATA_W-1:0] bridge_regs_wdata;
  logic bridge_regs_log_pop;
  logic [CTRL_IDX_W-1:0] bridge_regs_log_ctrl;
  logic regs_bridge_rsp_valid;
  logic regs_bridge_rsp_error;
  logic [REG_DATA_W-1:0] regs_bridge_rsp_rdata;
  logic [CTRL_IDX_W-1:0] bridge_access_log_ctrl;
  logic access_bridge_log_valid;
  gmb_log_t access_bridge_log_entry;
  logic [SNAPSHOT_W-1:0] access_bridge_snapshot;

  gmb_tap u_tap (
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdr_tap_tdo(tdr_tap_tdo),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .tap_tdr_ir(tap_tdr_ir),
      .tap_tdr_reset(tap_tdr_reset),
      .tap_tdr_capture(tap_tdr_capture),
      .tap_tdr_shift(tap_tdr_shift),
      .tap_tdr_update(tap_tdr_update)
  );

  // instruction decode
  assign select_idcode = (tap_tdr_ir == IR_IDCODE);
  assign select_reg_access = (tap_tdr_ir == IR_REG_ACCESS);
  assign select_status = (tap_tdr_ir == IR_STATUS);
  assign select_log = (tap_tdr_ir == IR_LOG);
  assign select_bypass = !(select_idcode || select_reg_access || select_status || select_log);

  always_comb begin
    unique case (1'b1)
      select_idcode: tdr_tap_tdo = idcode_tdo;
      select_reg_access: tdr_tap_tdo = reg_access_tdo;
      select_status: tdr_tap_tdo = status_tdo;
      select_log: tdr_tap_tdo = log_tdo;
      default: tdr_tap_tdo = bypass_tdo;
    endcase
  end

  gmb_tdr_shift #(
      .WIDTH(IDCODE_W)
  ) u_tdr_idcode (
      .tck(tck),
      .trst_n(trst_n),
      .tap_tdr_reset(tap_tdr_reset),
      .tap_tdr_capture(tap_tdr_capture),
      .tap_tdr_shift(tap_tdr_shift),
      .tdr_select(select_idcode),
      .tdi(tdi),
      .tdr_capture_value(IDCODE),
      .tdr_shift_value(unused_idcode_value),
      .tdr_tdo(idcode_tdo)
  );

  gmb_tdr_shift #(
      .WIDTH(1)
  ) u_tdr_bypass (
      .tck(tck),
      .trst_n(trst_n),
      .tap_tdr_reset(tap_tdr_reset),
      .tap_tdr_capture(tap_tdr_capture),
      .tap_tdr_shift(tap_tdr_shift),
      .tdr_select(select_bypass),
      .tdi(tdi),
      .tdr_capture_value(1'b0),
      .tdr_shift_value(unused_bypass_value),
      .tdr_tdo(bypass_tdo)
  );

  gmb_tdr_reg_access u_tdr_reg_access (
      .tck(tck),
      .trst_n(trst_n),
      .tap_tdr_reset(tap_tdr_reset),
      .tap_tdr_capture(tap_tdr_capture),
      .tap_tdr_shift(tap_tdr_shift),
      .tap_tdr_update(tap_tdr_update),
      .tdr_select(select_reg_access),
      .tdi(tdi),
      .tdr_tdo(reg_access_tdo),
      .bridge_tdr_sys_up(bridge_tdr_sys_up),
      .bridge_tdr_reg_busy(bridge_tdr_reg_busy),
      .bridge_tdr_reg_done(bridge_tdr_reg_done),
      .bridge_tdr_status(bridge_tdr_status),
      .bridge_tdr_rdata(bridge_tdr_rdata),
      .tdr_bridge_reg_go(tdr_bridge_reg_go),
      .tdr_bridge_reg_write(tdr_bridge_reg_write),
      .tdr_bridge_reg_addr(tdr_bridge_reg_addr),
      .tdr_bridge_reg_wdata(tdr_bridge_reg_wdata),
      .tdr_reg_status(tdr_reg_status)
  );

  assign status_capture_value = '{
          valid: bridge_tdr_snapshot_valid,
          reserved_30: 1'b0,
          status: tdr_reg_status,
          reserved_27: 1'b0,
          snapshot: bridge_tdr_snapshot
      };

  gmb_tdr_shift #(
      .WIDTH(STATUS_W)
  ) u_tdr_status (
      .tck(tck),
      .trst_n(trst_n),
      .tap_tdr_reset(tap_tdr_reset),
      .tap_tdr_capture(tap_tdr_capture),
      .tap_tdr_shift(tap_tdr_shift),
      .tdr_select(select_status),
      .tdi(tdi),
      .tdr_capture_value(status_capture_value),
      .tdr_shift_value(unused_status_value),
      .tdr_tdo(status_tdo)
  );

  gmb_tdr_log u_tdr_log (
      .tck(tck),
      .trst_n(trst_n),
      .tap_tdr_reset(tap_tdr_reset),
      .tap_tdr_capture(tap_tdr_capture),
      .tap_tdr_shift(tap_tdr_shift),
      .tap_tdr_update(tap_tdr_update),
      .tdr_select(select_log),
      .tdi(tdi),
      .tdr_tdo(log_tdo),
      .bridge_tdr_sys_up(bridge_tdr_sys_up),
      .bridge_tdr_log_busy(bridge_tdr_log_busy),
      .bridge_tdr_log_done(bridge_tdr_log_done),
      .bridge_tdr_status(bridge_tdr_status),
      .bridge_tdr_head_valid(bridge_tdr_head_valid),
      .bridge_tdr_head(bridge_tdr_head),
      .bridge_tdr_head_ctrl(bridge_tdr_head_ctrl),
      .tdr_bridge_log_go(tdr_bridge_log_go),
      .tdr_bridge_log_pop(tdr_bridge_log_pop),
      .tdr_bridge_log_ctrl(tdr_bridge_log_ctrl),
      .tdr_bridge_log_sel(tdr_bridge_log_sel)
  );

  // bridge
  assign access_bridge_snapshot = {
    sched_access_status.aborted,
    sched_access_status.stopped,
    sched_access_status.active,
    sched_access_status.ctrl_busy,
    sched_access_status.ctrl_pass,
    sched_access_status.ctrl_done
  };
  assign access_bridge_log_valid = ctrl_access_log_head[bridge_access_log_ctrl].valid;
  assign access_bridge_log_entry = ctrl_access_log_head[bridge_access_log_ctrl].entry;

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

  // register block; the APB port, where built, is requester 0 and the bridge the last
  logic [HOSTS-1:0] host_regs_valid;
  logic [HOSTS-1:0] regs_host_ready;
  logic [HOSTS-1:0] host_regs_write;
  logic [HOSTS-1:0][REG_ADDR_W-1:0] host_regs_addr;
  logic [HOSTS-1:0][REG_DATA_W-1:0] host_regs_wdata;
  logic [HOSTS-1:0] host_regs_log_pop;
  logic [HOSTS-1:0][CTRL_IDX_W-1:0] host_regs_log_ctrl;
  logic [HOSTS-1:0] host_regs_strb_bad;
  logic [HOSTS-1:0] regs_host_rsp_valid;
  logic regs_host_rsp_error;
  logic [REG_DATA_W-1:0] regs_host_rsp_rdata;

  assign host_regs_valid[BRIDGE_HOST] = bridge_regs_valid;
  assign host_regs_write[BRIDGE_HOST] = bridge_regs_write;
  assign host_regs_addr[BRIDGE_HOST] = bridge_regs_addr;
  assign host_regs_wdata[BRIDGE_HOST] = bridge_regs_wdata;
  assign host_regs_log_pop[BRIDGE_HOST] = bridge_regs_log_pop;
  assign host_regs_log_ctrl[BRIDGE_HOST] = bridge_regs_log_ctrl;
  assign host_regs_strb_bad[BRIDGE_HOST] = 1'b0;
  assign regs_bridge_ready = regs_host_ready[BRIDGE_HOST];
  assign regs_bridge_rsp_valid = regs_host_rsp_valid[BRIDGE_HOST];
  assign regs_bridge_rsp_error = regs_host_rsp_error;
  assign regs_bridge_rsp_rdata = regs_host_rsp_rdata;

  if (SAFETY) begin : g_apb
    gmb_apb u_apb (
        .clk(clk),
        .rst_n(rst_n),
        .psel(psel),
        .penable(penable),
        .pwrite(pwrite),
        .paddr(paddr),
        .pwdata(pwdata),
        .pstrb(pstrb),
        .pprot(pprot),
        .pready(pready),
        .prdata(prdata),
        .pslverr(pslverr),
        .apb_regs_valid(host_regs_valid[0]),
        .regs_apb_ready(regs_host_ready[0]),
        .apb_regs_write(host_regs_write[0]),
        .apb_regs_addr(host_regs_addr[0]),
        .apb_regs_wdata(host_regs_wdata[0]),
        .apb_regs_strb_bad(host_regs_strb_bad[0]),
        .regs_apb_rsp_valid(regs_host_rsp_valid[0]),
        .regs_apb_rsp_error(regs_host_rsp_error),
        .regs_apb_rsp_rdata(regs_host_rsp_rdata)
    );

    assign host_regs_log_pop[0]  = 1'b0;
    assign host_regs_log_ctrl[0] = '0;
  end else begin : g_no_apb
    logic unused_apb;

    assign unused_apb = ^{psel, penable, pwrite, paddr, pwdata, pstrb, pprot};
    assign pready = 1'b0;
    assign prdata = '0;
    assign pslverr = 1'b0;
  end

  gmb_regs #(
      .NUM_MACROS(NUM_MACROS),
      .NUM_CTRLS(NUM_CTRLS),
      .LOG_DEPTH(LOG_DEPTH),
      .LINK_STAGES(LINK_STAGES),
      .BUDGET_RESET(BUDGET_RESET),
      .SAFETY_BUILD(SAFETY),
      .HOSTS(HOSTS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .host_regs_valid(host_regs_valid),
      .regs_host_ready(regs_host_ready),
      .host_regs_write(host_regs_write),
      .host_regs_addr(host_regs_addr),
      .host_regs_wdata(host_regs_wdata),
      .host_regs_log_pop(host_regs_log_pop),
      .host_regs_log_ctrl(host_regs_log_ctrl),
      .host_regs_strb_bad(host_regs_strb_bad),
      .regs_host_rsp_valid(regs_host_rsp_valid),
      .regs_host_rsp_error(regs_host_rsp_error),
      .regs_host_rsp_rdata(regs_host_rsp_rdata),
      .regs_sched_cmd(access_sched_cmd),
      .sched_regs_status(sched_access_status),
      .regs_ctrl_prog_wr(access_ctrl_prog_wr),
      .regs_ctrl_prog_sel_ctrl(access_ctrl_prog_sel_ctrl),
      .regs_ctrl_prog_sel_index(access_ctrl_prog_sel_index),
      .ctrl_regs_prog_rdata(ctrl_access_prog_rdata),
      .regs_ctrl_log_pop(access_ctrl_log_pop),
      .ctrl_regs_log_head(ctrl_access_log_head),
      .regs_hub_repair_sel(access_hub_repair_sel),
      .hub_regs_repair_view(hub_access_repair_view),
      .hub_regs_unrepairable(hub_access_unrepairable),
      .regs_fuse_cmd(access_fuse_cmd),
      .fuse_regs_status(fuse_access_status),
      .regs_online_cfg(access_online_cfg),
      .regs_safety_clear(access_safety_clear),
      .regs_hub_fault_sel(access_hub_fault_sel),
      .hub_regs_fault(hub_access_fault),
      .hub_regs_safety(hub_access_safety),
      .regs_hub_online_sel(access_hub_online_sel),
      .hub_regs_online(hub_access_online),
      .regs_hub_ecc_sel(access_hub_ecc_sel),
      .regs_hub_ecc_clear(access_hub_ecc_clear),
      .hub_regs_ecc(hub_access_ecc),
      .hub_regs_powerup_due(hub_access_powerup_due)
  );

endmodule
