module gmb_regs
  import gmb_pkg::*;
  import gmb_regs_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter int unsigned NUM_CTRLS = 1,
    parameter int unsigned LOG_DEPTH = 64,
    parameter int unsigned LINK_STAGES = 1,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = 16'hFFFF,
    parameter bit SAFETY_BUILD = 1'b0,
    parameter int unsigned HOSTS = 1
) (
    input logic clk,
    input logic rst_n,

    // requesters, index 0 first
    input logic [HOSTS-1:0] host_regs_valid,
    output logic [HOSTS-1:0] regs_host_ready,
    input logic [HOSTS-1:0] host_regs_write,
    input logic [HOSTS-1:0][REG_ADDR_W-1:0] host_regs_addr,
    input logic [HOSTS-1:0][REG_DATA_W-1:0] host_regs_wdata,
    input logic [HOSTS-1:0] host_regs_log_pop,
    input logic [HOSTS-1:0][CTRL_IDX_W-1:0] host_regs_log_ctrl,
    input logic [HOSTS-1:0] host_regs_strb_bad,
    output logic [HOSTS-1:0] regs_host_rsp_valid,
    output logic regs_host_rsp_error,
    output logic [REG_DATA_W-1:0] regs_host_rsp_rdata,

    output gmb_run_cmd_t regs_sched_cmd,
    input gmb_run_status_t sched_regs_status,
    output gmb_prog_wr_t regs_ctrl_prog_wr,
    output logic [CTRL_IDX_W-1:0] regs_ctrl_prog_sel_ctrl,
    output logic [PROG_IDX_W-1:0] regs_ctrl_prog_sel_index,
    input logic [PROG_WORD_W-1:0] ctrl_regs_prog_rdata,
    output logic [CTRL_MAX-1:0] regs_ctrl_log_pop,
    input gmb_log_head_t [CTRL_MAX-1:0] ctrl_regs_log_head,

    // repair results and the fuse controller
    output logic [MACRO_IDX_W-1:0] regs_hub_repair_sel,
    input gmb_repair_view_t hub_regs_repair_view,
    input logic [MACRO_MAX-1:0] hub_regs_unrepairable,
    output gmb_fuse_cmd_e regs_fuse_cmd,
    input gmb_fuse_status_t fuse_regs_status,

    // safety build
    output gmb_online_cfg_t regs_online_cfg,
    output logic [CTRL_MAX-1:0] regs_safety_clear,
    output logic [CTRL_IDX_W-1:0] regs_hub_fault_sel,
    input gmb_fault_rec_t hub_regs_fault,
    input gmb_safety_status_t hub_regs_safety,
    output logic [CTRL_IDX_W-1:0] regs_hub_online_sel,
    input gmb_online_status_t hub_regs_online,
    input logic hub_regs_powerup_due,

    // functional error records, both builds
    output logic [CTRL_IDX_W-1:0] regs_hub_ecc_sel,
    output logic [CTRL_MAX-1:0] regs_hub_ecc_clear,
    input gmb_ecc_record_t hub_regs_ecc
);

  localparam int unsigned HOST_IDX_W = clog2_min1(HOSTS);

  // accept stage
  logic [HOSTS-1:0] grant;
  logic [HOST_IDX_W-1:0] grant_index;
  logic accept_block;
  logic load;
  logic accept;
  gmb_regs_req_t req;

  // request arrays padded to the index range, so that every index value names a host
  gmb_regs_req_t [(2**HOST_IDX_W)-1:0] host_req_padded;

  // execute stage
  logic exec_valid_q;
  logic [HOST_IDX_W-1:0] exec_host_q;
  logic exec_partial_q;

  // register areas
  logic run_regs_hit;
  logic [ERR_W-1:0] run_regs_fail;
  logic run_regs_effect;
  logic run_regs_pending;
  logic [REG_DATA_W-1:0] run_regs_rdata;
  logic run_regs_active;
  logic log_regs_hit;
  logic [ERR_W-1:0] log_regs_fail;
  logic log_regs_effect;
  logic log_regs_pending;
  logic [REG_DATA_W-1:0] log_regs_rdata;
  logic safety_regs_hit;
  logic [ERR_W-1:0] safety_regs_fail;
  logic safety_regs_effect;
  logic safety_regs_pending;
  logic [REG_DATA_W-1:0] safety_regs_rdata;

  // merged result of the executed access
  logic [ERR_W-1:0] area_fail;
  logic [ERR_W-1:0] fail;
  logic exec_effect;

  // fixed priority, lowest index first
  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int unsigned host = 0; host < HOSTS; host++) begin
      if (host_regs_valid[host] && grant == '0) begin
        grant[host] = 1'b1;
        grant_index = HOST_IDX_W'(host);
      end
    end
  end

  for (genvar host = 0; host < 2 ** HOST_IDX_W; host++) begin : g_host_pad
    if (host < HOSTS) begin : g_host
      assign host_req_padded[host] = '{
              write: host_regs_write[host],
              addr: host_regs_addr[host],
              wdata: host_regs_wdata[host],
              log_pop: host_regs_log_pop[host],
              log_ctrl: host_regs_log_ctrl[host],
              strb_bad: host_regs_strb_bad[host]
          };
    end else begin : g_none
      assign host_req_padded[host] = '0;
    end
  end

  // Hold new accesses for two cycles after a side effect, so the next access sees the
  // program store, the log head and the run state that the effect left. The areas load
  // every presented request, so that their execute registers do not wait on this block.
  assign exec_effect = run_regs_effect || log_regs_effect || safety_regs_effect;
  assign accept_block = exec_effect || run_regs_pending || log_regs_pending || safety_regs_pending;
  assign regs_host_ready = accept_block ? '0 : grant;
  assign load = (grant != '0);
  assign accept = load && !accept_block;
  assign req = host_req_padded[grant_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_valid_q <= 1'b0;
      exec_host_q <= '0;
      exec_partial_q <= 1'b0;
    end else begin
      exec_valid_q <= accept;
      if (load) begin
        exec_host_q <= grant_index;
        exec_partial_q <= req.write && req.strb_bad;
      end
    end
  end

  // register areas, each with its own copy of the executed request and its own read word
  gmb_regs_run #(
      .NUM_MACROS(NUM_MACROS),
      .NUM_CTRLS(NUM_CTRLS),
      .LOG_DEPTH(LOG_DEPTH),
      .LINK_STAGES(LINK_STAGES),
      .BUDGET_RESET(BUDGET_RESET),
      .SAFETY_BUILD(SAFETY_BUILD)
  ) u_run_regs (
      .clk(clk),
      .rst_n(rst_n),
      .regs_run_req(req),
      .regs_run_load(load),
      .regs_run_accept(accept),
      .run_regs_hit(run_regs_hit),
      .run_regs_fail(run_regs_fail),
      .run_regs_effect(run_regs_effect),
      .run_regs_pending(run_regs_pending),
      .run_regs_rdata(run_regs_rdata),
      .regs_run_fail(fail),
      .run_regs_active(run_regs_active),
      .regs_sched_cmd(regs_sched_cmd),
      .sched_regs_status(sched_regs_status),
      .regs_ctrl_prog_wr(regs_ctrl_prog_wr),
      .regs_ctrl_prog_sel_ctrl(regs_ctrl_prog_sel_ctrl),
      .regs_ctrl_prog_sel_index(regs_ctrl_prog_sel_index),
      .ctrl_regs_prog_rdata(ctrl_regs_prog_rdata),
      .fuse_regs_busy(fuse_regs_status.busy),
      .hub_regs_powerup_due(hub_regs_powerup_due)
  );

  gmb_regs_log #(
      .NUM_CTRLS(NUM_CTRLS),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_log_regs (
      .clk(clk),
      .rst_n(rst_n),
      .regs_log_req(req),
      .regs_log_load(load),
      .regs_log_accept(accept),
      .log_regs_hit(log_regs_hit),
      .log_regs_fail(log_regs_fail),
      .log_regs_effect(log_regs_effect),
      .log_regs_pending(log_regs_pending),
      .log_regs_rdata(log_regs_rdata),
      .run_log_active(run_regs_active),
      .regs_ctrl_log_pop(regs_ctrl_log_pop),
      .ctrl_regs_log_head(ctrl_regs_log_head),
      .sched_regs_ctrl_busy(sched_regs_status.ctrl_busy),
      .sched_regs_ctrl_done(sched_regs_status.ctrl_done),
      .sched_regs_ctrl_pass(sched_regs_status.ctrl_pass),
      .regs_hub_repair_sel(regs_hub_repair_sel),
      .hub_regs_repair_view(hub_regs_repair_view),
      .hub_regs_unrepairable(hub_regs_unrepairable),
      .regs_fuse_cmd(regs_fuse_cmd),
      .fuse_regs_status(fuse_regs_status),
      .regs_hub_ecc_sel(regs_hub_ecc_sel),
      .regs_hub_ecc_clear(regs_hub_ecc_clear),
      .hub_regs_ecc(hub_regs_ecc)
  );

  gmb_regs_safety #(
      .NUM_MACROS(NUM_MACROS),
      .NUM_CTRLS(NUM_CTRLS),
      .SAFETY_BUILD(SAFETY_BUILD)
  ) u_safety_regs (
      .clk(clk),
      .rst_n(rst_n),
      .regs_safety_req(req),
      .regs_safety_load(load),
      .regs_safety_accept(accept),
      .safety_regs_hit(safety_regs_hit),
      .safety_regs_fail(safety_regs_fail),
      .safety_regs_effect(safety_regs_effect),
      .safety_regs_pending(safety_regs_pending),
      .safety_regs_rdata(safety_regs_rdata),
      .regs_online_cfg(regs_online_cfg),
      .regs_safety_clear(regs_safety_clear),
      .regs_hub_fault_sel(regs_hub_fault_sel),
      .hub_regs_fault(hub_regs_fault),
      .hub_regs_safety(hub_regs_safety),
      .regs_hub_online_sel(regs_hub_online_sel),
      .hub_regs_online(hub_regs_online)
  );

  // an address that no area decodes is unmapped, and a partial write is refused after the
  // address checks, ahead of every other check
  always_comb begin
    area_fail = run_regs_fail | log_regs_fail | safety_regs_fail;
    area_fail[ERR_UNMAPPED] = !(run_regs_hit || log_regs_hit || safety_regs_hit);
    fail = area_fail;
    if (exec_partial_q && !area_fail[ERR_UNMAPPED] && !area_fail[ERR_READ_ONLY]) begin
      fail = '0;
      fail[ERR_BAD_VALUE] = 1'b1;
    end
  end

  // Response, two cycles after the accept. Each area registers its own read word, which is 0
  // unless the area holds the register read, so the read data is the OR of the three words.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_host_rsp_valid <= '0;
      regs_host_rsp_error <= 1'b0;
    end else begin
      regs_host_rsp_valid <= exec_valid_q ? (HOSTS'(1) << exec_host_q) : '0;
      if (exec_valid_q) begin
        regs_host_rsp_error <= (fail != '0);
      end
    end
  end

  assign regs_host_rsp_rdata = run_regs_rdata | log_regs_rdata | safety_regs_rdata;

endmodule
