module gmb_hub
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter int unsigned NUM_CTRLS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1,
    parameter int unsigned LOG_DEPTH = 64,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = 16'hFFFF,
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT,
    parameter bit SAFETY = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CTRLS-1:0] func_rst_n,
    output logic hub_rst_n,
    output logic [NUM_CTRLS-1:0] hub_func_rst_n,
    output logic [NUM_CTRLS-1:0] hub_win_rst_n,

    input  logic tck,
    input  logic tms,
    input  logic tdi,
    input  logic trst_n,
    output logic tdo,
    output logic tdo_en,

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

    output logic fuse_rd_req,
    output logic [FUSE_ADDR_W-1:0] fuse_rd_addr,
    input logic fuse_rd_ack,
    input logic [FUSE_DATA_W-1:0] fuse_rd_data,
    output logic fuse_pgm_req,
    output logic [FUSE_ADDR_W-1:0] fuse_pgm_addr,
    output logic [FUSE_BIT_W-1:0] fuse_pgm_bit,
    input logic fuse_pgm_ack,

    output logic [NUM_CTRLS-1:0] ctrl_done,
    output logic [NUM_CTRLS-1:0] ctrl_pass,
    output logic [NUM_CTRLS-1:0] safety_error,

    output logic [NUM_MACROS-1:0] win_req,
    input  logic [NUM_MACROS-1:0] win_gnt,

    output gmb_link_down_t [NUM_MACROS-1:0] hub_wrap_link,
    input  gmb_link_up_t   [NUM_MACROS-1:0] wrap_hub_link,
    output gmb_win_down_t  [NUM_MACROS-1:0] hub_wrap_win,
    input  gmb_win_up_t    [NUM_MACROS-1:0] wrap_hub_win
);

  function automatic bit ctrls_cover_table();
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (int'(MACRO_CFG[macro].ctrl) >= NUM_CTRLS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  if (NUM_CTRLS < 1 || NUM_CTRLS > CTRL_MAX || !ctrls_cover_table()) begin : g_bad_ctrls
    $error(
        "NUM_CTRLS %0d must be 1 to %0d and above every controller of the table",
        NUM_CTRLS,
        CTRL_MAX
    );
  end

  // resets
  gmb_reset_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_rst_n(hub_rst_n)
  );

  for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_func_rst
    gmb_reset_sync u_func_rst_sync (
        .clk(clk),
        .rst_n(func_rst_n[ctrl]),
        .sync_rst_n(hub_func_rst_n[ctrl])
    );

    // the online window state is reset only while both resets are asserted
    gmb_reset_sync u_win_rst_sync (
        .clk(clk),
        .rst_n(rst_n | func_rst_n[ctrl]),
        .sync_rst_n(hub_win_rst_n[ctrl])
    );
  end

  // test access
  gmb_run_cmd_t access_sched_cmd;
  gmb_run_status_t sched_access_status;
  gmb_prog_wr_t access_ctrl_prog_wr;
  logic [CTRL_IDX_W-1:0] access_ctrl_prog_sel_ctrl;
  logic [PROG_IDX_W-1:0] access_ctrl_prog_sel_index;
  logic [PROG_WORD_W-1:0] ctrl_access_prog_rdata;
  logic [NUM_CTRLS-1:0][PROG_WORD_W-1:0] ctrl_prog_rdata;
  logic [CTRL_MAX-1:0] access_ctrl_log_pop;
  gmb_log_head_t [CTRL_MAX-1:0] ctrl_access_log_head;
  logic [MACRO_IDX_W-1:0] access_hub_repair_sel;
  gmb_repair_view_t hub_access_repair_view;
  logic [MACRO_MAX-1:0] hub_access_unrepairable;
  gmb_fuse_cmd_e access_fuse_cmd;
  gmb_fuse_status_t fuse_access_status;
  gmb_online_cfg_t access_online_cfg;
  logic [CTRL_MAX-1:0] access_safety_clear;
  logic [CTRL_IDX_W-1:0] access_hub_fault_sel;
  gmb_fault_rec_t hub_access_fault;
  gmb_safety_status_t hub_access_safety;
  logic [CTRL_IDX_W-1:0] access_hub_online_sel;
  gmb_online_status_t hub_access_online;
  logic [CTRL_IDX_W-1:0] access_hub_ecc_sel;
  logic [CTRL_MAX-1:0] access_hub_ecc_clear;
  gmb_ecc_record_t hub_access_ecc;
  logic powerup_access_due;
  // read by the power-up checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CTRLS-1:0] powerup_hub_due;
  /* verilator lint_on UNUSEDSIGNAL */

  gmb_access #(
      .NUM_MACROS(NUM_MACROS),
      .NUM_CTRLS(NUM_CTRLS),
      .LOG_DEPTH(LOG_DEPTH),
      .LINK_STAGES(LINK_STAGES),
      .BUDGET_RESET(BUDGET_RESET),
      .IDCODE(IDCODE),
      .SAFETY(SAFETY)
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
      .access_hub_ecc_sel(access_hub_ecc_sel),
      .access_hub_ecc_clear(access_hub_ecc_clear),
      .hub_access_ecc(hub_access_ecc),
      .hub_access_powerup_due(powerup_access_due)
  );

  assign ctrl_access_prog_rdata = (int'(access_ctrl_prog_sel_ctrl) < NUM_CTRLS) ?
      ctrl_prog_rdata[access_ctrl_prog_sel_ctrl] : '0;

  // absent controllers read as empty logs
  for (genvar ctrl = NUM_CTRLS; ctrl < CTRL_MAX; ctrl++) begin : g_absent
    assign ctrl_access_log_head[ctrl] = '0;
  end

  if (NUM_CTRLS < CTRL_MAX) begin : g_absent_unused
    logic unused_absent;

    assign unused_absent = ^{
        access_ctrl_log_pop[CTRL_MAX-1:NUM_CTRLS],
        access_safety_clear[CTRL_MAX-1:NUM_CTRLS],
        access_hub_ecc_clear[CTRL_MAX-1:NUM_CTRLS]
    };
  end

  // repair results for the registers; a result that was not analysed is not unrepairable
  always_comb begin
    hub_access_repair_view  = '0;
    hub_access_unrepairable = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      hub_access_unrepairable[macro] = wrap_hub_link[macro].bira.done &&
          !wrap_hub_link[macro].bira.repairable && !wrap_hub_link[macro].bira.not_analysed;
      if (access_hub_repair_sel == MACRO_IDX_W'(macro)) begin
        hub_access_repair_view.loaded = wrap_hub_link[macro].repair_loaded;
        hub_access_repair_view.spare_rows = MACRO_CFG[macro].spare_rows;
        hub_access_repair_view.spare_cols = MACRO_CFG[macro].spare_cols;
        hub_access_repair_view.bira = wrap_hub_link[macro].bira;
      end
    end
  end

  // scheduler
  logic [NUM_MACROS-1:0] sched_wrap_run_clear;
  logic sched_wrap_run_en;
  logic [NUM_MACROS-1:0] sched_wrap_lane_start;
  logic sched_wrap_run_abort;
  logic sched_ctrl_run_clear;
  gmb_algo_e sched_ctrl_algo;
  gmb_settings_t sched_ctrl_settings;
  logic sched_ctrl_abort;
  logic sched_ctrl_log_clear_next;
  logic [NUM_CTRLS-1:0] ctrl_sched_load_done;
  logic [NUM_CTRLS-1:0] ctrl_sched_drained;
  logic [NUM_CTRLS-1:0] ctrl_sched_prog_concurrent;
  logic [NUM_CTRLS-1:0] ctrl_sched_log_blocked;
  gmb_run_cmd_t powerup_sched_cmd;
  logic sched_powerup_run;
  logic online_sched_busy;

  gmb_scheduler #(
      .NUM_MACROS (NUM_MACROS),
      .NUM_CTRLS  (NUM_CTRLS),
      .MACRO_CFG  (MACRO_CFG),
      .LINK_STAGES(LINK_STAGES)
  ) u_scheduler (
      .clk(clk),
      .rst_n(hub_rst_n),
      .access_sched_cmd(access_sched_cmd),
      .powerup_sched_cmd(powerup_sched_cmd),
      .sched_powerup_run(sched_powerup_run),
      .online_sched_busy(online_sched_busy),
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
      .sched_ctrl_log_clear_next(sched_ctrl_log_clear_next),
      .ctrl_sched_load_done(ctrl_sched_load_done),
      .ctrl_sched_drained(ctrl_sched_drained),
      .ctrl_sched_prog_concurrent(ctrl_sched_prog_concurrent),
      .ctrl_sched_log_blocked(ctrl_sched_log_blocked),
      .sched_hub_ctrl_done(ctrl_done),
      .sched_hub_ctrl_pass(ctrl_pass)
  );

  // controllers up to the highest of the table, including those that serve no macro
  logic [NUM_CTRLS-1:0] ctrl_wrap_load_valid;
  logic [NUM_CTRLS-1:0][LOAD_IDX_W-1:0] ctrl_wrap_load_index;
  logic [NUM_CTRLS-1:0][LOAD_DATA_W-1:0] ctrl_wrap_load_data;
  logic [NUM_CTRLS-1:0][NUM_MACROS-1:0] ctrl_wrap_fail_credit;
  logic [NUM_CTRLS-1:0][NUM_MACROS-1:0] ctrl_wrap_pool_grant;
  logic [NUM_CTRLS-1:0][NUM_MACROS-1:0] ctrl_wrap_pool_wait;
  logic [NUM_CTRLS-1:0] ctrl_hub_log_write;
  gmb_log_t [NUM_CTRLS-1:0] ctrl_hub_log_entry;

  for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_ctrl
    gmb_controller #(
        .CTRL_INDEX (ctrl),
        .NUM_MACROS (NUM_MACROS),
        .MACRO_CFG  (MACRO_CFG),
        .LOG_DEPTH  (LOG_DEPTH),
        .LINK_STAGES(LINK_STAGES)
    ) u_controller (
        .clk(clk),
        .rst_n(hub_rst_n),
        .sched_ctrl_run_clear(sched_ctrl_run_clear),
        .sched_ctrl_algo(sched_ctrl_algo),
        .sched_ctrl_settings(sched_ctrl_settings),
        .sched_ctrl_abort(sched_ctrl_abort),
        .sched_ctrl_log_clear_next(sched_ctrl_log_clear_next),
        .ctrl_sched_load_done(ctrl_sched_load_done[ctrl]),
        .ctrl_wrap_load_valid(ctrl_wrap_load_valid[ctrl]),
        .ctrl_wrap_load_index(ctrl_wrap_load_index[ctrl]),
        .ctrl_wrap_load_data(ctrl_wrap_load_data[ctrl]),
        .ctrl_wrap_fail_credit(ctrl_wrap_fail_credit[ctrl]),
        .ctrl_wrap_pool_grant(ctrl_wrap_pool_grant[ctrl]),
        .ctrl_wrap_pool_wait(ctrl_wrap_pool_wait[ctrl]),
        .wrap_ctrl_link(wrap_hub_link),
        .ctrl_sched_drained(ctrl_sched_drained[ctrl]),
        .ctrl_sched_log_blocked(ctrl_sched_log_blocked[ctrl]),
        .access_ctrl_prog_wr(access_ctrl_prog_wr),
        .access_ctrl_prog_sel_index(access_ctrl_prog_sel_index),
        .ctrl_access_prog_rdata(ctrl_prog_rdata[ctrl]),
        .ctrl_sched_prog_concurrent(ctrl_sched_prog_concurrent[ctrl]),
        .access_ctrl_log_pop(access_ctrl_log_pop[ctrl]),
        .ctrl_access_log_head(ctrl_access_log_head[ctrl]),
        .ctrl_hub_log_write(ctrl_hub_log_write[ctrl]),
        .ctrl_hub_log_entry(ctrl_hub_log_entry[ctrl])
    );
  end

  // functional error records
  gmb_ecc_event_t [NUM_MACROS-1:0] wrap_record_event;
  gmb_ecc_record_t [NUM_CTRLS-1:0] record_access_rec;
  logic [NUM_CTRLS-1:0] record_fault_valid;
  logic [NUM_CTRLS-1:0][MACRO_IDX_W-1:0] record_fault_macro;
  logic [NUM_CTRLS-1:0][ADDR_W-1:0] record_fault_addr;

  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      wrap_record_event[macro] = wrap_hub_link[macro].ecc_event;
    end
  end

  for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_record
    gmb_ecc_record #(
        .CTRL_INDEX(ctrl),
        .NUM_MACROS(NUM_MACROS),
        .MACRO_CFG (MACRO_CFG)
    ) u_ecc_record (
        .clk(clk),
        .rst_n(hub_rst_n),
        .wrap_record_event(wrap_record_event),
        .access_record_clear(access_hub_ecc_clear[ctrl]),
        .record_access_rec(record_access_rec[ctrl]),
        .record_fault_valid(record_fault_valid[ctrl]),
        .record_fault_macro(record_fault_macro[ctrl]),
        .record_fault_addr(record_fault_addr[ctrl])
    );
  end

  assign hub_access_ecc = (int'(access_hub_ecc_sel) < NUM_CTRLS) ?
      record_access_rec[access_hub_ecc_sel] : '0;

  // repair chain and fuses
  logic [NUM_MACROS-1:0] fuse_wrap_shift;
  logic [NUM_MACROS-1:0] fuse_wrap_capture;
  logic [NUM_MACROS-1:0] fuse_wrap_update;
  logic [NUM_MACROS-1:0] fuse_wrap_update_all;
  logic [NUM_MACROS-1:0] fuse_wrap_si;

  gmb_fuse_ctrl #(
      .NUM_MACROS (NUM_MACROS),
      .NUM_CTRLS  (NUM_CTRLS),
      .MACRO_CFG  (MACRO_CFG),
      .LINK_STAGES(LINK_STAGES)
  ) u_fuse_ctrl (
      .clk(clk),
      .rst_n(hub_rst_n),
      .func_rst_n(hub_func_rst_n),
      .access_fuse_cmd(access_fuse_cmd),
      .fuse_access_status(fuse_access_status),
      .fuse_rd_req(fuse_rd_req),
      .fuse_rd_addr(fuse_rd_addr),
      .fuse_rd_ack(fuse_rd_ack),
      .fuse_rd_data(fuse_rd_data),
      .fuse_pgm_req(fuse_pgm_req),
      .fuse_pgm_addr(fuse_pgm_addr),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_pgm_ack(fuse_pgm_ack),
      .fuse_wrap_shift(fuse_wrap_shift),
      .fuse_wrap_capture(fuse_wrap_capture),
      .fuse_wrap_update(fuse_wrap_update),
      .fuse_wrap_update_all(fuse_wrap_update_all),
      .fuse_wrap_si(fuse_wrap_si),
      .wrap_fuse_link(wrap_hub_link)
  );

  // safety build: power-up run, fault report and online engines
  logic [NUM_MACROS-1:0] powerup_wrap_release;

  if (SAFETY) begin : g_safety
    gmb_online_status_t [NUM_CTRLS-1:0] online_status;
    logic [NUM_CTRLS-1:0] online_busy;
    logic [NUM_CTRLS-1:0] online_fault_valid;
    gmb_fault_rec_t [NUM_CTRLS-1:0] online_fault;
    logic [NUM_CTRLS-1:0][NUM_MACROS-1:0] online_win_req;
    gmb_win_down_t [NUM_CTRLS-1:0] online_win;
    logic [NUM_CTRLS-1:0][MACRO_IDX_W-1:0] online_win_macro;
    logic [NUM_MACROS-1:0] online_held;
    logic [NUM_MACROS-1:0] wrap_powerup_loaded;
    gmb_safety_status_t powerup_status;

    always_comb begin
      for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
        wrap_powerup_loaded[macro] = wrap_hub_link[macro].repair_loaded;
      end
    end

    gmb_powerup #(
        .NUM_MACROS(NUM_MACROS),
        .NUM_CTRLS(NUM_CTRLS),
        .MACRO_CFG(MACRO_CFG),
        .LINK_STAGES(LINK_STAGES),
        .BUDGET_RESET(BUDGET_RESET)
    ) u_powerup (
        .clk(clk),
        .rst_n(hub_rst_n),
        .func_rst_n(hub_func_rst_n),
        .fuse_powerup_status(fuse_access_status),
        .wrap_powerup_loaded(wrap_powerup_loaded),
        .sched_powerup_status(sched_access_status),
        .sched_powerup_run(sched_powerup_run),
        .powerup_sched_cmd(powerup_sched_cmd),
        .powerup_wrap_release(powerup_wrap_release),
        .powerup_access_due(powerup_access_due),
        .powerup_hub_due(powerup_hub_due),
        .powerup_hub_status(powerup_status)
    );

    always_comb begin
      hub_access_safety = powerup_status;
      hub_access_safety.safety_error = CTRL_MAX'(safety_error);
    end

    gmb_fault_report #(
        .NUM_CTRLS(NUM_CTRLS)
    ) u_fault_report (
        .clk(clk),
        .rst_n(hub_rst_n),
        .sched_fault_powerup_run(sched_powerup_run),
        .ctrl_fault_log_write(ctrl_hub_log_write),
        .ctrl_fault_log_entry(ctrl_hub_log_entry),
        .online_fault_valid(online_fault_valid),
        .online_fault_rec(online_fault),
        .record_fault_valid(record_fault_valid),
        .record_fault_macro(record_fault_macro),
        .record_fault_addr(record_fault_addr),
        .access_fault_clear(access_safety_clear[NUM_CTRLS-1:0]),
        .access_fault_sel(access_hub_fault_sel),
        .fault_access_rec(hub_access_fault),
        .fault_hub_safety_error(safety_error)
    );

    for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_online
      gmb_online #(
          .CTRL_INDEX (ctrl),
          .NUM_MACROS (NUM_MACROS),
          .MACRO_CFG  (MACRO_CFG),
          .LINK_STAGES(LINK_STAGES)
      ) u_online (
          .clk(clk),
          .rst_n(hub_rst_n),
          .func_rst_n(hub_func_rst_n[ctrl]),
          .win_rst_n(hub_win_rst_n[ctrl]),
          .access_online_cfg(access_online_cfg),
          .hub_online_held(online_held),
          .sched_online_active(sched_access_status.active),
          .online_sched_busy(online_busy[ctrl]),
          .online_win_req(online_win_req[ctrl]),
          .win_gnt(win_gnt),
          .online_hub_win(online_win[ctrl]),
          .online_hub_win_macro(online_win_macro[ctrl]),
          .wrap_online_win(wrap_hub_win),
          .online_fault_valid(online_fault_valid[ctrl]),
          .online_fault_rec(online_fault[ctrl]),
          .online_access_status(online_status[ctrl])
      );
    end

    assign online_sched_busy = |online_busy;

    always_comb begin
      for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
        online_held[macro] = wrap_hub_link[macro].func_hold;
      end
    end
    assign hub_access_online = (int'(access_hub_online_sel) < NUM_CTRLS) ?
        online_status[access_hub_online_sel] : '0;

    always_comb begin
      win_req = '0;
      for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
        win_req = win_req | online_win_req[ctrl];
      end
    end

    for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_win
      localparam int unsigned CTRL = int'(MACRO_CFG[macro].ctrl);

      assign hub_wrap_win[macro] = (online_win_macro[CTRL] == MACRO_IDX_W'(macro)) ?
          online_win[CTRL] : '0;
    end
  end else begin : g_production
    logic unused_safety;

    // the production build has no power-up run, no fault report and no online engine
    assign unused_safety = ^{
        win_gnt,
        wrap_hub_win,
        access_online_cfg,
        access_safety_clear,
        access_hub_fault_sel,
        access_hub_online_sel,
        ctrl_hub_log_write,
        ctrl_hub_log_entry,
        sched_powerup_run,
        record_fault_valid,
        record_fault_macro,
        record_fault_addr
    };
    assign powerup_sched_cmd = '0;
    assign powerup_wrap_release = '0;
    assign powerup_access_due = 1'b0;
    assign powerup_hub_due = '0;
    assign online_sched_busy = 1'b0;
    assign hub_access_safety = '0;
    assign hub_access_fault = '0;
    assign hub_access_online = '0;
    assign safety_error = '0;
    assign win_req = '0;

    for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_no_win
      assign hub_wrap_win[macro] = '0;
    end
  end

  // down words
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
      hub_wrap_link[macro].pool_grant = ctrl_wrap_pool_grant[CTRL][macro];
      hub_wrap_link[macro].pool_wait = ctrl_wrap_pool_wait[CTRL][macro];
      hub_wrap_link[macro].repair_shift = fuse_wrap_shift[macro];
      hub_wrap_link[macro].repair_capture = fuse_wrap_capture[macro];
      hub_wrap_link[macro].repair_update = fuse_wrap_update[macro];
      hub_wrap_link[macro].repair_update_all = fuse_wrap_update_all[macro];
      hub_wrap_link[macro].repair_si = fuse_wrap_si[macro];
      hub_wrap_link[macro].powerup_release = powerup_wrap_release[macro];
    end
  end

endmodule
