module gmb_hub
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1,
    parameter int unsigned LOG_DEPTH = 64,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = 16'hFFFF,
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic [CTRL_NUM-1:0] func_rst_n,
    output logic hub_rst_n,
    output logic [CTRL_NUM-1:0] hub_func_rst_n,

    input  logic tck,
    input  logic tms,
    input  logic tdi,
    input  logic trst_n,
    output logic tdo,
    output logic tdo_en,

    output logic fuse_rd_req,
    output logic [FUSE_ADDR_W-1:0] fuse_rd_addr,
    input logic fuse_rd_ack,
    input logic [FUSE_DATA_W-1:0] fuse_rd_data,
    output logic fuse_pgm_req,
    output logic [FUSE_ADDR_W-1:0] fuse_pgm_addr,
    output logic [FUSE_BIT_W-1:0] fuse_pgm_bit,
    input logic fuse_pgm_ack,

    output logic [CTRL_NUM-1:0] ctrl_done,
    output logic [CTRL_NUM-1:0] ctrl_pass,

    output gmb_link_down_t [NUM_MACROS-1:0] hub_wrap_link,
    input  gmb_link_up_t   [NUM_MACROS-1:0] wrap_hub_link
);

  // resets
  gmb_reset_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_rst_n(hub_rst_n)
  );

  for (genvar ctrl = 0; ctrl < CTRL_NUM; ctrl++) begin : g_func_rst
    gmb_reset_sync u_func_rst_sync (
        .clk(clk),
        .rst_n(func_rst_n[ctrl]),
        .sync_rst_n(hub_func_rst_n[ctrl])
    );
  end

  // test access
  gmb_run_cmd_t access_sched_cmd;
  gmb_run_status_t sched_access_status;
  gmb_prog_wr_t access_ctrl_prog_wr;
  logic [CTRL_IDX_W-1:0] access_ctrl_prog_sel_ctrl;
  logic [PROG_IDX_W-1:0] access_ctrl_prog_sel_index;
  logic [PROG_WORD_W-1:0] ctrl_access_prog_rdata;
  logic [CTRL_NUM-1:0][PROG_WORD_W-1:0] ctrl_prog_rdata;
  logic [CTRL_NUM-1:0] access_ctrl_log_pop;
  gmb_log_head_t [CTRL_NUM-1:0] ctrl_access_log_head;

  gmb_access #(
      .NUM_MACROS(NUM_MACROS),
      .LOG_DEPTH(LOG_DEPTH),
      .LINK_STAGES(LINK_STAGES),
      .BUDGET_RESET(BUDGET_RESET),
      .IDCODE(IDCODE)
  ) u_access (
      .clk(clk),
      .rst_n(hub_rst_n),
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
      .ctrl_access_log_head(ctrl_access_log_head)
  );

  assign ctrl_access_prog_rdata = ctrl_prog_rdata[access_ctrl_prog_sel_ctrl];

  // scheduler
  logic [NUM_MACROS-1:0] sched_wrap_run_clear;
  logic sched_wrap_run_en;
  logic [NUM_MACROS-1:0] sched_wrap_lane_start;
  logic sched_wrap_run_abort;
  logic sched_ctrl_run_clear;
  gmb_algo_e sched_ctrl_algo;
  gmb_settings_t sched_ctrl_settings;
  logic sched_ctrl_abort;
  logic [CTRL_NUM-1:0] ctrl_sched_load_done;
  logic [CTRL_NUM-1:0] ctrl_sched_drained;

  gmb_scheduler #(
      .NUM_MACROS (NUM_MACROS),
      .MACRO_CFG  (MACRO_CFG),
      .LINK_STAGES(LINK_STAGES)
  ) u_scheduler (
      .clk(clk),
      .rst_n(hub_rst_n),
      .access_sched_cmd(access_sched_cmd),
      .sched_access_status(sched_access_status),
      .wrap_sched_link(wrap_hub_link),
      .sched_wrap_run_clear(sched_wrap_run_clear),
      .sched_wrap_run_en(sched_wrap_run_en),
      .sched_wrap_lane_start(sched_wrap_lane_start),
      .sched_wrap_run_abort(sched_wrap_run_abort),
      .sched_ctrl_run_clear(sched_ctrl_run_clear),
      .sched_ctrl_algo(sched_ctrl_algo),
      .sched_ctrl_settings(sched_ctrl_settings),
      .sched_ctrl_abort(sched_ctrl_abort),
      .ctrl_sched_load_done(ctrl_sched_load_done),
      .ctrl_sched_drained(ctrl_sched_drained),
      .sched_hub_ctrl_done(ctrl_done),
      .sched_hub_ctrl_pass(ctrl_pass)
  );

  // controllers, including those that serve no macro
  logic [CTRL_NUM-1:0] ctrl_wrap_load_valid;
  logic [CTRL_NUM-1:0][LOAD_IDX_W-1:0] ctrl_wrap_load_index;
  logic [CTRL_NUM-1:0][LOAD_DATA_W-1:0] ctrl_wrap_load_data;
  logic [CTRL_NUM-1:0][NUM_MACROS-1:0] ctrl_wrap_fail_credit;

  for (genvar ctrl = 0; ctrl < CTRL_NUM; ctrl++) begin : g_ctrl
    gmb_controller #(
        .CTRL_INDEX(ctrl),
        .NUM_MACROS(NUM_MACROS),
        .MACRO_CFG (MACRO_CFG),
        .LOG_DEPTH (LOG_DEPTH)
    ) u_controller (
        .clk(clk),
        .rst_n(hub_rst_n),
        .sched_ctrl_run_clear(sched_ctrl_run_clear),
        .sched_ctrl_algo(sched_ctrl_algo),
        .sched_ctrl_settings(sched_ctrl_settings),
        .sched_ctrl_abort(sched_ctrl_abort),
        .ctrl_sched_load_done(ctrl_sched_load_done[ctrl]),
        .ctrl_wrap_load_valid(ctrl_wrap_load_valid[ctrl]),
        .ctrl_wrap_load_index(ctrl_wrap_load_index[ctrl]),
        .ctrl_wrap_load_data(ctrl_wrap_load_data[ctrl]),
        .ctrl_wrap_fail_credit(ctrl_wrap_fail_credit[ctrl]),
        .wrap_ctrl_link(wrap_hub_link),
        .ctrl_sched_drained(ctrl_sched_drained[ctrl]),
        .access_ctrl_prog_wr(access_ctrl_prog_wr),
        .access_ctrl_prog_sel_index(access_ctrl_prog_sel_index),
        .ctrl_access_prog_rdata(ctrl_prog_rdata[ctrl]),
        .access_ctrl_log_pop(access_ctrl_log_pop[ctrl]),
        .ctrl_access_log_head(ctrl_access_log_head[ctrl])
    );
  end

  // down words; the repair chain is not built, so its fields stay 0
  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_down
    localparam int unsigned CTRL = int'(MACRO_CFG[macro].ctrl);

    always_comb begin
      hub_wrap_link[macro] = '0;
      hub_wrap_link[macro].run_clear = sched_wrap_run_clear[macro];
      hub_wrap_link[macro].run_en = sched_wrap_run_en;
      hub_wrap_link[macro].lane_start = sched_wrap_lane_start[macro];
      hub_wrap_link[macro].run_abort = sched_wrap_run_abort;
      hub_wrap_link[macro].load_valid = ctrl_wrap_load_valid[CTRL];
      hub_wrap_link[macro].load_index = ctrl_wrap_load_index[CTRL];
      hub_wrap_link[macro].load_data = ctrl_wrap_load_data[CTRL];
      hub_wrap_link[macro].fail_credit = ctrl_wrap_fail_credit[CTRL][macro];
    end
  end

  // the fuse controller is not built, so its requests stay idle and its answers unread
  logic unused_fuse_answer;

  assign unused_fuse_answer = ^{fuse_rd_ack, fuse_rd_data, fuse_pgm_ack};
  assign fuse_rd_req = 1'b0;
  assign fuse_rd_addr = '0;
  assign fuse_pgm_req = 1'b0;
  assign fuse_pgm_addr = '0;
  assign fuse_pgm_bit = '0;

endmodule
