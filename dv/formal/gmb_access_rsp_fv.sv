module gmb_access_rsp_fv
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = gmb_table_full_pkg::NUM_MACROS,
    parameter int unsigned NUM_CTRLS = gmb_table_full_pkg::NUM_CTRLS,
    parameter int unsigned LOG_DEPTH = 64,
    parameter int unsigned LINK_STAGES = 1,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = gmb_table_full_pkg::BUDGET_RESET
) (
    input logic clk,
    input logic rst_n,
    input logic tck,
    input logic tms,
    input logic tdi,
    input logic trst_n,
    input gmb_run_status_t sched_access_status,
    input logic [PROG_WORD_W-1:0] ctrl_access_prog_rdata,
    input gmb_log_head_t [CTRL_MAX-1:0] ctrl_access_log_head,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [REG_ADDR_W-1:0] paddr,
    input logic [REG_DATA_W-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input gmb_repair_view_t hub_access_repair_view,
    input logic [MACRO_MAX-1:0] hub_access_unrepairable,
    input gmb_fuse_status_t fuse_access_status,
    input gmb_fault_rec_t hub_access_fault,
    input gmb_safety_status_t hub_access_safety,
    input gmb_online_status_t hub_access_online,
    input logic hub_access_powerup_due
);

  logic tdo;
  logic tdo_en;
  gmb_run_cmd_t access_sched_cmd;
  gmb_prog_wr_t access_ctrl_prog_wr;
  logic [CTRL_IDX_W-1:0] access_ctrl_prog_sel_ctrl;
  logic [PROG_IDX_W-1:0] access_ctrl_prog_sel_index;
  logic [CTRL_MAX-1:0] access_ctrl_log_pop;
  logic pready;
  logic [REG_DATA_W-1:0] prdata;
  logic pslverr;
  logic [MACRO_IDX_W-1:0] access_hub_repair_sel;
  gmb_fuse_cmd_e access_fuse_cmd;
  gmb_online_cfg_t access_online_cfg;
  logic [CTRL_MAX-1:0] access_safety_clear;
  logic [CTRL_IDX_W-1:0] access_hub_fault_sel;
  logic [CTRL_IDX_W-1:0] access_hub_online_sel;

  gmb_access #(
      .NUM_MACROS(NUM_MACROS),
      .NUM_CTRLS(NUM_CTRLS),
      .LOG_DEPTH(LOG_DEPTH),
      .LINK_STAGES(LINK_STAGES),
      .BUDGET_RESET(BUDGET_RESET),
      .SAFETY(1'b1)
  ) u_access (
      .clk(clk),
      .rst_n(rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .access_sched_cmd(access_sched_cmd),
      .sched_access_status(sched_access_status),
      .access_ctrl_prog_wr(access_ctrl_prog_wr),
      .access_ctrl_prog_sel_ctrl(access_ctrl_prog_sel_ctrl),
      .access_ctrl_prog_sel_index(access_ctrl_prog_sel_index),
      .ctrl_access_prog_rdata(ctrl_access_prog_rdata),
      .access_ctrl_log_pop(access_ctrl_log_pop),
      .ctrl_access_log_head(ctrl_access_log_head),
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
      .access_hub_repair_sel(access_hub_repair_sel),
      .hub_access_repair_view(hub_access_repair_view),
      .hub_access_unrepairable(hub_access_unrepairable),
      .access_fuse_cmd(access_fuse_cmd),
      .fuse_access_status(fuse_access_status),
      .access_online_cfg(access_online_cfg),
      .access_safety_clear(access_safety_clear),
      .access_hub_fault_sel(access_hub_fault_sel),
      .hub_access_fault(hub_access_fault),
      .hub_access_safety(hub_access_safety),
      .access_hub_online_sel(access_hub_online_sel),
      .hub_access_online(hub_access_online),
      .hub_access_powerup_due(hub_access_powerup_due)
  );

  // environment: reset in the first cycle, then free, with the test access side as black
  // boxes, so that the bridge presents any request at any time
  gmb_reset_fv #(
      .FREE(1'b1)
  ) u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init ()
  );

  // the APB port's own view of the register block is the model that gmb_apb_miter_fv
  // assumes
  logic accept;
  logic model_rsp_valid;

  assign accept = u_access.g_apb.u_apb.apb_regs_valid && u_access.g_apb.u_apb.regs_apb_ready;

  gmb_regs_rsp_model u_model (
      .clk(clk),
      .rst_n(rst_n),
      .accept(accept),
      .rsp_valid(model_rsp_valid)
  );

  always_comb begin
    assert (u_access.g_apb.u_apb.regs_apb_rsp_valid == model_rsp_valid);
  end

  // reachable states
  always_comb begin
    if (rst_n) begin
      cover (accept && u_access.regs_bridge_rsp_valid);
      cover (accept && u_access.bridge_regs_valid);
      cover (pready && !pwrite && prdata != '0);
    end
  end

endmodule
