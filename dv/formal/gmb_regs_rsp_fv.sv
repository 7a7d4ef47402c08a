module gmb_regs_rsp_fv
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = gmb_table_full_pkg::NUM_MACROS,
    parameter int unsigned NUM_CTRLS = gmb_table_full_pkg::NUM_CTRLS,
    parameter int unsigned LOG_DEPTH = 64,
    parameter int unsigned LINK_STAGES = 1,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = gmb_table_full_pkg::BUDGET_RESET,
    parameter bit SAFETY = 1'b1,
    // requesters as gmb_access places them
    localparam int unsigned HOSTS = SAFETY ? 2 : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [HOSTS-1:0] host_regs_valid,
    input logic [HOSTS-1:0] host_regs_write,
    input logic [HOSTS-1:0][REG_ADDR_W-1:0] host_regs_addr,
    input logic [HOSTS-1:0][REG_DATA_W-1:0] host_regs_wdata,
    input logic [HOSTS-1:0] host_regs_log_pop,
    input logic [HOSTS-1:0][CTRL_IDX_W-1:0] host_regs_log_ctrl,
    input logic [HOSTS-1:0] host_regs_strb_bad,
    input gmb_run_status_t sched_regs_status,
    input logic [PROG_WORD_W-1:0] ctrl_regs_prog_rdata,
    input gmb_log_head_t [CTRL_MAX-1:0] ctrl_regs_log_head,
    input gmb_repair_view_t hub_regs_repair_view,
    input logic [MACRO_MAX-1:0] hub_regs_unrepairable,
    input gmb_fuse_status_t fuse_regs_status,
    input gmb_fault_rec_t hub_regs_fault,
    input gmb_safety_status_t hub_regs_safety,
    input gmb_online_status_t hub_regs_online,
    input logic hub_regs_powerup_due
);

  logic [HOSTS-1:0] regs_host_ready;
  logic [HOSTS-1:0] regs_host_rsp_valid;
  logic regs_host_rsp_error;
  logic [REG_DATA_W-1:0] regs_host_rsp_rdata;
  gmb_run_cmd_t regs_sched_cmd;
  gmb_prog_wr_t regs_ctrl_prog_wr;
  logic [CTRL_IDX_W-1:0] regs_ctrl_prog_sel_ctrl;
  logic [PROG_IDX_W-1:0] regs_ctrl_prog_sel_index;
  logic [CTRL_MAX-1:0] regs_ctrl_log_pop;
  logic [MACRO_IDX_W-1:0] regs_hub_repair_sel;
  gmb_fuse_cmd_e regs_fuse_cmd;
  gmb_online_cfg_t regs_online_cfg;
  logic [CTRL_MAX-1:0] regs_safety_clear;
  logic [CTRL_IDX_W-1:0] regs_hub_fault_sel;
  logic [CTRL_IDX_W-1:0] regs_hub_online_sel;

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
      .regs_sched_cmd(regs_sched_cmd),
      .sched_regs_status(sched_regs_status),
      .regs_ctrl_prog_wr(regs_ctrl_prog_wr),
      .regs_ctrl_prog_sel_ctrl(regs_ctrl_prog_sel_ctrl),
      .regs_ctrl_prog_sel_index(regs_ctrl_prog_sel_index),
      .ctrl_regs_prog_rdata(ctrl_regs_prog_rdata),
      .regs_ctrl_log_pop(regs_ctrl_log_pop),
      .ctrl_regs_log_head(ctrl_regs_log_head),
      .regs_hub_repair_sel(regs_hub_repair_sel),
      .hub_regs_repair_view(hub_regs_repair_view),
      .hub_regs_unrepairable(hub_regs_unrepairable),
      .regs_fuse_cmd(regs_fuse_cmd),
      .fuse_regs_status(fuse_regs_status),
      .regs_online_cfg(regs_online_cfg),
      .regs_safety_clear(regs_safety_clear),
      .regs_hub_fault_sel(regs_hub_fault_sel),
      .hub_regs_fault(hub_regs_fault),
      .hub_regs_safety(hub_regs_safety),
      .regs_hub_online_sel(regs_hub_online_sel),
      .hub_regs_online(hub_regs_online),
      .hub_regs_powerup_due(hub_regs_powerup_due)
  );

  // environment: reset in the first cycle, then free, as are all requests and the
  // status inputs
  gmb_reset_fv #(
      .FREE(1'b1)
  ) u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init ()
  );

  // every requester, the APB port included, sees its response exactly in the second
  // cycle after its accept and at no other time
  logic [HOSTS-1:0] accept;
  logic [HOSTS-1:0] model_rsp_valid;

  for (genvar host = 0; host < HOSTS; host++) begin : g_host
    assign accept[host] = host_regs_valid[host] && regs_host_ready[host];

    gmb_regs_rsp_model u_model (
        .clk(clk),
        .rst_n(rst_n),
        .accept(accept[host]),
        .rsp_valid(model_rsp_valid[host])
    );
  end

  always_comb begin
    assert (regs_host_rsp_valid == model_rsp_valid);
    if (rst_n) assert ((accept & (accept - HOSTS'(1))) == '0);
  end

  // reachable states
  always_comb begin
    if (rst_n) begin
      cover (accept[0] && regs_host_rsp_valid[HOSTS-1]);
      cover (host_regs_valid == '1 && accept[0]);
      cover (host_regs_valid[HOSTS-1] && !regs_host_ready[HOSTS-1] && model_rsp_valid[0]);
    end
  end

endmodule
