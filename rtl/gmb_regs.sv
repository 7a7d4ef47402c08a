module gmb_regs
  import gmb_pkg::*;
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
    input logic hub_regs_powerup_due
);

  localparam int unsigned HOST_IDX_W = clog2_min1(HOSTS);
  localparam int unsigned ERR_W = 7;
  localparam int unsigned ERR_UNMAPPED = 0;
  localparam int unsigned ERR_READ_ONLY = 1;
  localparam int unsigned ERR_PROG_LOCKED = 2;
  localparam int unsigned ERR_RUN_ACTIVE = 3;
  localparam int unsigned ERR_LOG_EMPTY = 4;
  localparam int unsigned ERR_BAD_VALUE = 5;
  localparam int unsigned ERR_FUSE_BUSY = 6;
  localparam logic [WINDOW_W-1:0] ONLINE_WORDS_RESET = 7'd16;
  localparam logic [ONLINE_INTERVAL_W-1:0] ONLINE_INTERVAL_RESET = 24'd4096;
  localparam logic [ONLINE_TIMEOUT_W-1:0] ONLINE_TIMEOUT_RESET = 16'd256;
  localparam int unsigned RUN_CFG_W = 15;
  localparam int unsigned ELEM_OP_COUNT_LSB = 5;
  localparam int unsigned START_GUARD = 3;
  localparam int unsigned GUARD_W = 2;
  localparam logic [PROG_IDX_W-1:0] PROG_IDX_COUNT = 4'd8;
  localparam logic [REG_DATA_W-1:0] REG_RUN_RANGE_RESET = 32'h3FFF_0000;
  localparam logic [MACRO_MAX-1:0] MACRO_MASK = MACRO_MAX'((MACRO_MAX + 1)'(1) << NUM_MACROS) - 1'b1;
  localparam logic [CTRL_MAX-1:0] CTRL_MASK = CTRL_MAX'((CTRL_MAX + 1)'(1) << NUM_CTRLS) - 1'b1;
  localparam logic [REG_DATA_W-1:0] CONFIG_VALUE = {
    4'd0, 4'(LINK_STAGES), 8'(LOG_DEPTH), 3'd0, SAFETY_BUILD, 4'(NUM_CTRLS), 8'(NUM_MACROS)
  };

  function automatic logic ctrl_absent(logic [CTRL_IDX_W-1:0] ctrl);
    return int'(ctrl) >= NUM_CTRLS;
  endfunction

  typedef struct packed {
    logic either_down;
    logic col_fast;
    logic [WALK_W-1:0] walk_passes;
    gmb_bg_e bg;
    gmb_algo_e algo;
  } gmb_run_cfg_t;

  // accept stage
  logic [HOSTS-1:0] grant;
  logic accept_block;
  logic accept;
  logic [HOST_IDX_W-1:0] grant_index;

  // request arrays padded to the index range, so that every index value names a host
  logic [(2**HOST_IDX_W)-1:0] host_write_padded;
  logic [(2**HOST_IDX_W)-1:0][REG_ADDR_W-1:0] host_addr_padded;
  logic [(2**HOST_IDX_W)-1:0][REG_DATA_W-1:0] host_wdata_padded;
  logic [(2**HOST_IDX_W)-1:0] host_log_pop_padded;
  logic [(2**HOST_IDX_W)-1:0][CTRL_IDX_W-1:0] host_log_ctrl_padded;
  logic [(2**HOST_IDX_W)-1:0] host_strb_bad_padded;

  // execute stage
  logic exec_valid_q;
  logic [HOST_IDX_W-1:0] exec_host_q;
  logic exec_write_q;
  logic [REG_ADDR_W-1:0] exec_addr_q;
  logic [REG_DATA_W-1:0] exec_wdata_q;
  logic exec_log_pop_q;
  logic [CTRL_IDX_W-1:0] exec_log_ctrl_q;
  logic exec_strb_bad_q;
  logic exec_repair_sel_write_q;

  // registers
  gmb_run_cfg_t run_cfg_q;
  logic [ROW_W-1:0] row_first_q;
  logic [ROW_W-1:0] row_last_q;
  logic [BUDGET_W-1:0] budget_q;
  logic [MACRO_MAX-1:0] run_sel_q;
  logic [ERR_W-1:0] err_q;
  logic [PROG_IDX_W-1:0] prog_sel_index_q;
  logic [CTRL_IDX_W-1:0] prog_sel_ctrl_q;
  logic [CTRL_IDX_W-1:0] log_sel_q;
  logic [GUARD_W-1:0] start_guard_q;
  logic start_q;
  logic abort_q;
  logic prog_wr_valid_q;
  logic [CTRL_IDX_W-1:0] prog_wr_ctrl_q;
  logic [PROG_IDX_W-1:0] prog_wr_index_q;
  logic [PROG_WORD_W-1:0] prog_wr_data_q;
  logic [CTRL_MAX-1:0] log_pop_q;
  logic [MACRO_IDX_W-1:0] repair_sel_q;
  logic [MACRO_IDX_W-1:0] repair_sel_d;
  gmb_repair_view_t repair_view_q;
  gmb_fuse_cmd_e fuse_cmd_q;
  logic [CTRL_MAX-1:0] safety_clear_q;
  logic [CTRL_IDX_W-1:0] fault_sel_q;
  logic [CTRL_IDX_W-1:0] online_sel_q;
  gmb_online_cfg_t online_cfg_q;

  // decode results
  logic [REG_DATA_W-1:0] read_data;
  logic [ERR_W-1:0] fail;
  logic do_start;
  logic do_abort;
  logic do_prog_write;
  logic do_log_pop;
  logic [CTRL_IDX_W-1:0] pop_ctrl;
  logic write_run_cfg;
  logic write_run_range;
  logic write_budget;
  logic write_run_sel;
  logic write_err;
  logic write_prog_sel;
  logic write_log_sel;
  logic do_fuse_cmd;
  logic do_safety_clear;
  logic write_fault_sel;
  logic write_online_ctrl;
  logic write_online_words;
  logic write_online_interval;
  logic write_online_timeout;
  logic write_online_macro;
  logic write_online_sel;
  logic exec_effect;
  logic run_active;
  logic run_starting;
  gmb_log_head_t sel_head;
  gmb_log_t sel_entry;
  gmb_dir_e wdata_dir;
  logic [OP_CNT_W-1:0] wdata_op_count;
  typedef logic [7:0][REG_DATA_W-1:0] fail_words_t;
  fail_words_t fail_words;
  gmb_run_cfg_t wdata_run_cfg;
  logic [1:0] word2;
  logic [2:0] word3;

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

  // hold new accesses for two cycles after a side effect, so the next access sees the
  // program store, the log head and the run state that the effect left
  assign exec_effect = exec_valid_q &&
      (do_start || do_abort || do_prog_write || do_log_pop || do_fuse_cmd || do_safety_clear);
  assign accept_block = exec_effect || start_q || abort_q || prog_wr_valid_q || (log_pop_q != '0) ||
      (fuse_cmd_q != FUSE_CMD_NONE) || (safety_clear_q != '0);
  assign regs_host_ready = accept_block ? '0 : grant;
  assign accept = (grant != '0) && !accept_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_valid_q <= 1'b0;
    end else begin
      exec_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      exec_host_q <= grant_index;
      exec_write_q <= host_write_padded[grant_index];
      exec_addr_q <= host_addr_padded[grant_index];
      exec_wdata_q <= host_wdata_padded[grant_index];
      exec_log_pop_q <= host_log_pop_padded[grant_index];
      exec_log_ctrl_q <= host_log_ctrl_padded[grant_index];
      exec_strb_bad_q <= host_strb_bad_padded[grant_index];
      exec_repair_sel_write_q <= host_write_padded[grant_index] &&
          !host_log_pop_padded[grant_index] && !host_strb_bad_padded[grant_index] &&
          (host_addr_padded[grant_index] == REG_REPAIR_SEL);
    end
  end

  for (genvar host = 0; host < 2 ** HOST_IDX_W; host++) begin : g_host_pad
    if (host < HOSTS) begin : g_host
      assign host_write_padded[host] = host_regs_write[host];
      assign host_addr_padded[host] = host_regs_addr[host];
      assign host_wdata_padded[host] = host_regs_wdata[host];
      assign host_log_pop_padded[host] = host_regs_log_pop[host];
      assign host_log_ctrl_padded[host] = host_regs_log_ctrl[host];
      assign host_strb_bad_padded[host] = host_regs_strb_bad[host];
    end else begin : g_none
      assign host_write_padded[host] = 1'b0;
      assign host_addr_padded[host] = '0;
      assign host_wdata_padded[host] = '0;
      assign host_log_pop_padded[host] = 1'b0;
      assign host_log_ctrl_padded[host] = '0;
      assign host_strb_bad_padded[host] = 1'b0;
    end
  end

  // execute
  assign run_starting = start_q || (start_guard_q != '0);
  assign run_active = sched_regs_status.active || run_starting;
  assign sel_head = ctrl_regs_log_head[log_sel_q];
  assign sel_entry = sel_head.valid ? sel_head.entry : '0;
  assign wdata_dir = gmb_dir_e'(exec_wdata_q[1:0]);
  assign wdata_op_count = exec_wdata_q[ELEM_OP_COUNT_LSB+:OP_CNT_W];
  assign fail_words = fail_words_t'(sel_entry.fail.fail_bits);
  assign wdata_run_cfg = gmb_run_cfg_t'(exec_wdata_q[RUN_CFG_W-1:0]);
  assign word2 = exec_addr_q[3:2];
  assign word3 = exec_addr_q[4:2];

  always_comb begin
    read_data = '0;
    fail = '0;
    do_start = 1'b0;
    do_abort = 1'b0;
    do_prog_write = 1'b0;
    do_log_pop = 1'b0;
    pop_ctrl = log_sel_q;
    write_run_cfg = 1'b0;
    write_run_range = 1'b0;
    write_budget = 1'b0;
    write_run_sel = 1'b0;
    write_err = 1'b0;
    write_prog_sel = 1'b0;
    write_log_sel = 1'b0;
    do_fuse_cmd = 1'b0;
    do_safety_clear = 1'b0;
    write_fault_sel = 1'b0;
    write_online_ctrl = 1'b0;
    write_online_words = 1'b0;
    write_online_interval = 1'b0;
    write_online_timeout = 1'b0;
    write_online_macro = 1'b0;
    write_online_sel = 1'b0;

    if (exec_log_pop_q) begin
      // pop requested by the log TDR
      pop_ctrl = exec_log_ctrl_q;
      if (!ctrl_regs_log_head[exec_log_ctrl_q].valid) begin
        fail[ERR_LOG_EMPTY] = 1'b1;
      end else begin
        do_log_pop = 1'b1;
      end
    end else if (exec_addr_q[1:0] != 2'b00) begin
      fail[ERR_UNMAPPED] = 1'b1;
    end else begin
      unique casez (exec_addr_q)
        REG_ID: begin
          read_data = REG_ID_VALUE;
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        REG_CONFIG: begin
          read_data = CONFIG_VALUE;
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        REG_RUN_CTRL: begin
          if (exec_write_q && exec_wdata_q[1]) begin
            do_abort = run_active;
          end else if (exec_write_q && exec_wdata_q[0]) begin
            if (run_active || hub_regs_powerup_due) begin
              fail[ERR_RUN_ACTIVE] = 1'b1;
            end else if (fuse_regs_status.busy) begin
              fail[ERR_FUSE_BUSY] = 1'b1;
            end else if (row_first_q > row_last_q) begin
              fail[ERR_BAD_VALUE] = 1'b1;
            end else begin
              do_start = 1'b1;
            end
          end
        end
        REG_RUN_CFG: begin
          read_data = REG_DATA_W'(run_cfg_q);
          if (exec_write_q) begin
            if (wdata_run_cfg.algo > ALGO_PROG || wdata_run_cfg.bg > BG_WALK0) begin
              fail[ERR_BAD_VALUE] = 1'b1;
            end else begin
              write_run_cfg = 1'b1;
            end
          end
        end
        REG_RUN_RANGE: begin
          read_data = {2'b00, row_last_q, 2'b00, row_first_q};
          write_run_range = exec_write_q;
        end
        REG_BUDGET: begin
          read_data = REG_DATA_W'(budget_q);
          write_budget = exec_write_q;
        end
        {
          REG_RUN_SEL0[REG_ADDR_W-1:4], 4'b??00
        } : begin
          read_data = run_sel_q[word2*REG_DATA_W+:REG_DATA_W];
          write_run_sel = exec_write_q;
        end
        REG_RUN_STATUS: begin
          read_data = {
            sched_regs_status.ctrl_busy,
            sched_regs_status.ctrl_pass,
            sched_regs_status.ctrl_done,
            5'd0,
            sched_regs_status.aborted,
            sched_regs_status.stopped,
            sched_regs_status.active
          };
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        REG_RUN_CYCLES: begin
          read_data = sched_regs_status.cycles;
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        REG_ERR: begin
          read_data = REG_DATA_W'(err_q);
          write_err = exec_write_q;
        end
        {
          REG_MACRO_DONE0[REG_ADDR_W-1:4], 4'b??00
        } : begin
          read_data = sched_regs_status.macro_done[word2*REG_DATA_W+:REG_DATA_W];
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        {
          REG_MACRO_FAIL0[REG_ADDR_W-1:4], 4'b??00
        } : begin
          read_data = sched_regs_status.macro_fail[word2*REG_DATA_W+:REG_DATA_W];
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        REG_PROG_SEL: begin
          read_data = REG_DATA_W'({prog_sel_ctrl_q, prog_sel_index_q});
          if (exec_write_q) begin
            if (ctrl_absent(exec_wdata_q[PROG_IDX_W+:CTRL_IDX_W])) begin
              fail[ERR_BAD_VALUE] = 1'b1;
            end else begin
              write_prog_sel = 1'b1;
            end
          end
        end
        REG_PROG_DATA: begin
          if (prog_sel_index_q == PROG_IDX_COUNT) begin
            read_data = REG_DATA_W'(ctrl_regs_prog_rdata[ELEM_CNT_W-1:0]);
          end else if (prog_sel_index_q < PROG_IDX_COUNT) begin
            read_data = ctrl_regs_prog_rdata;
          end
          if (exec_write_q) begin
            if (sched_regs_status.ctrl_busy[prog_sel_ctrl_q] || run_starting) begin
              fail[ERR_PROG_LOCKED] = 1'b1;
            end else if (prog_sel_index_q > PROG_IDX_COUNT) begin
              fail[ERR_BAD_VALUE] = 1'b1;
            end else if (prog_sel_index_q == PROG_IDX_COUNT) begin
              if (exec_wdata_q[ELEM_CNT_W-1:0] == '0
                  || exec_wdata_q[ELEM_CNT_W-1:0] > ELEM_CNT_W'(PROG_ELEMS)) begin
                fail[ERR_BAD_VALUE] = 1'b1;
              end else begin
                do_prog_write = 1'b1;
              end
            end else if (wdata_dir != DIR_PAUSE
                && (wdata_op_count == '0 || wdata_op_count > OP_CNT_W'(PROG_OPS))) begin
              fail[ERR_BAD_VALUE] = 1'b1;
            end else begin
              do_prog_write = 1'b1;
            end
          end
        end
        REG_LOG_SEL: begin
          read_data = REG_DATA_W'(log_sel_q);
          if (exec_write_q) begin
            if (ctrl_absent(exec_wdata_q[CTRL_IDX_W-1:0])) begin
              fail[ERR_BAD_VALUE] = 1'b1;
            end else begin
              write_log_sel = 1'b1;
            end
          end
        end
        REG_LOG_STATUS: begin
          read_data = REG_DATA_W'({sel_head.level == LOG_LEVEL_W'(LOG_DEPTH), sel_head.level});
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        REG_LOG_POP: begin
          if (exec_write_q) begin
            if (!sel_head.valid) begin
              fail[ERR_LOG_EMPTY] = 1'b1;
            end else begin
              do_log_pop = 1'b1;
            end
          end
        end
        {
          REG_LOG_HEAD0[REG_ADDR_W-1:5], 5'b???00
        } : begin
          unique case (word3)
            3'd0: begin
              read_data = {
                sel_entry.fail.walk,
                7'd0,
                sel_entry.fail.bg,
                sel_entry.fail.op,
                sel_entry.fail.elem,
                sel_entry.macro,
                sel_head.valid
              };
            end
            3'd1: read_data = {sel_entry.fail.addr, 1'b0, sel_entry.fail.col, sel_entry.fail.row};
            3'd2: read_data = sel_entry.fail.stamp;
            default: begin
              read_data = fail_words[word3-3'd3];
            end
          endcase
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        {
          REG_CTRL_STATUS0[REG_ADDR_W-1:5], 5'b???00
        } : begin
          if (ctrl_absent(word3)) begin
            fail[ERR_UNMAPPED] = 1'b1;
          end else begin
            read_data = {
              16'd0,
              ctrl_regs_log_head[word3].level,
              5'd0,
              sched_regs_status.ctrl_pass[word3],
              sched_regs_status.ctrl_done[word3],
              sched_regs_status.ctrl_busy[word3]
            };
            fail[ERR_READ_ONLY] = exec_write_q;
          end
        end
        REG_REPAIR_SEL: begin
          read_data = REG_DATA_W'(repair_sel_q);
        end
        REG_REPAIR_STATUS: begin
          read_data = {
            16'd0,
            repair_view_q.spare_cols,
            repair_view_q.spare_rows,
            1'b0,
            repair_view_q.loaded,
            repair_view_q.bira.alloc.col_en,
            repair_view_q.bira.alloc.row_en,
            repair_view_q.bira.col_new,
            repair_view_q.bira.row_new,
            repair_view_q.bira.repairable,
            repair_view_q.bira.done
          };
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        REG_REPAIR_ROWS: begin
          read_data = {
            2'd0, repair_view_q.bira.alloc.row_addr[1], 2'd0, repair_view_q.bira.alloc.row_addr[0]
          };
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        REG_REPAIR_COLS: begin
          read_data = {
            8'd0, repair_view_q.bira.alloc.col_addr[1], 8'd0, repair_view_q.bira.alloc.col_addr[0]
          };
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        {
          REG_UNREPAIRABLE0[REG_ADDR_W-1:4], 4'b??00
        } : begin
          read_data = hub_regs_unrepairable[word2*REG_DATA_W+:REG_DATA_W];
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        REG_FUSE_CMD: begin
          if (exec_write_q) begin
            if (run_active) begin
              fail[ERR_RUN_ACTIVE] = 1'b1;
            end else if (fuse_regs_status.busy) begin
              fail[ERR_FUSE_BUSY] = 1'b1;
            end else if (exec_wdata_q[2:0] == FUSE_CMD_NONE || exec_wdata_q[2:0] > FUSE_CMD_VERIFY) begin
              fail[ERR_BAD_VALUE] = 1'b1;
            end else begin
              do_fuse_cmd = 1'b1;
            end
          end
        end
        REG_FUSE_STATUS: begin
          read_data = {
            26'd0,
            fuse_regs_status.verify_err,
            fuse_regs_status.conflict,
            fuse_regs_status.parity_err,
            fuse_regs_status.marker,
            fuse_regs_status.loaded,
            fuse_regs_status.busy
          };
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        REG_FUSE_COUNT: begin
          read_data = {
            fuse_regs_status.parity_errors,
            fuse_regs_status.mismatches,
            fuse_regs_status.conflicts,
            fuse_regs_status.programmed
          };
          fail[ERR_READ_ONLY] = exec_write_q;
        end
        default: begin
          if (SAFETY_BUILD) begin
            unique casez (exec_addr_q)
              REG_SAFETY_STATUS: begin
                read_data = {
                  7'd0,
                  hub_regs_safety.powerup_active,
                  hub_regs_safety.powerup_pass,
                  hub_regs_safety.powerup_done,
                  hub_regs_safety.safety_error
                };
                fail[ERR_READ_ONLY] = exec_write_q;
              end
              REG_SAFETY_CLEAR: begin
                do_safety_clear = exec_write_q && ((exec_wdata_q[CTRL_MAX-1:0] & CTRL_MASK) != '0);
              end
              REG_FAULT_SEL: begin
                read_data = REG_DATA_W'(fault_sel_q);
                if (exec_write_q) begin
                  if (ctrl_absent(exec_wdata_q[CTRL_IDX_W-1:0])) begin
                    fail[ERR_BAD_VALUE] = 1'b1;
                  end else begin
                    write_fault_sel = 1'b1;
                  end
                end
              end
              REG_FAULT_INFO: begin
                read_data = {
                  17'd0,
                  hub_regs_fault.elem,
                  1'b0,
                  hub_regs_fault.macro,
                  1'b0,
                  hub_regs_fault.cause,
                  hub_regs_fault.valid
                };
                fail[ERR_READ_ONLY] = exec_write_q;
              end
              REG_FAULT_WHERE: begin
                read_data = REG_DATA_W'(hub_regs_fault.where);
                fail[ERR_READ_ONLY] = exec_write_q;
              end
              REG_ONLINE_CTRL: begin
                read_data = REG_DATA_W'(online_cfg_q.enable);
                write_online_ctrl = exec_write_q;
              end
              REG_ONLINE_WORDS: begin
                read_data = REG_DATA_W'(online_cfg_q.words);
                if (exec_write_q) begin
                  if (exec_wdata_q[WINDOW_W-1:0] == '0 ||
                      exec_wdata_q[WINDOW_W-1:0] > WINDOW_W'(WINDOW_MAX) ||
                      exec_wdata_q[REG_DATA_W-1:WINDOW_W] != '0) begin
                    fail[ERR_BAD_VALUE] = 1'b1;
                  end else begin
                    write_online_words = 1'b1;
                  end
                end
              end
              REG_ONLINE_INTERVAL: begin
                read_data = REG_DATA_W'(online_cfg_q.interval);
                write_online_interval = exec_write_q;
              end
              REG_ONLINE_TIMEOUT: begin
                read_data = REG_DATA_W'(online_cfg_q.timeout);
                write_online_timeout = exec_write_q;
              end
              {
                REG_ONLINE_MACRO0[REG_ADDR_W-1:4], 4'b??00
              } : begin
                read_data = online_cfg_q.macro_en[word2*REG_DATA_W+:REG_DATA_W];
                write_online_macro = exec_write_q;
              end
              REG_ONLINE_SEL: begin
                read_data = REG_DATA_W'(online_sel_q);
                if (exec_write_q) begin
                  if (ctrl_absent(exec_wdata_q[CTRL_IDX_W-1:0])) begin
                    fail[ERR_BAD_VALUE] = 1'b1;
                  end else begin
                    write_online_sel = 1'b1;
                  end
                end
              end
              REG_ONLINE_COUNT: begin
                read_data = {hub_regs_online.timeouts, hub_regs_online.windows};
                fail[ERR_READ_ONLY] = exec_write_q;
              end
              REG_ONLINE_STATUS: begin
                read_data = {
                  21'd0,
                  hub_regs_online.macro,
                  1'b0,
                  hub_regs_online.restore,
                  hub_regs_online.open,
                  hub_regs_online.req
                };
                fail[ERR_READ_ONLY] = exec_write_q;
              end
              default: begin
                fail[ERR_UNMAPPED] = 1'b1;
              end
            endcase
          end else begin
            fail[ERR_UNMAPPED] = 1'b1;
          end
        end
      endcase
    end

    // a partial write is refused after the address checks, ahead of every other check
    if (exec_strb_bad_q && exec_write_q && !fail[ERR_UNMAPPED] && !fail[ERR_READ_ONLY]) begin
      fail = '0;
      fail[ERR_BAD_VALUE] = 1'b1;
      do_start = 1'b0;
      do_abort = 1'b0;
      do_prog_write = 1'b0;
      do_log_pop = 1'b0;
      do_fuse_cmd = 1'b0;
      do_safety_clear = 1'b0;
      write_err = 1'b0;
    end

    if (exec_write_q) begin
      read_data = '0;
    end
  end

  // register state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cfg_q <= '0;
      row_first_q <= '0;
      row_last_q <= ROW_W'(REG_RUN_RANGE_RESET >> 16);
      budget_q <= BUDGET_RESET;
      run_sel_q <= '0;
      prog_sel_index_q <= '0;
      prog_sel_ctrl_q <= '0;
      log_sel_q <= '0;
    end else if (exec_valid_q && (fail == '0)) begin
      if (write_run_cfg) begin
        run_cfg_q <= wdata_run_cfg;
      end
      if (write_run_range) begin
        row_first_q <= exec_wdata_q[ROW_W-1:0];
        row_last_q  <= exec_wdata_q[16+:ROW_W];
      end
      if (write_budget) begin
        budget_q <= exec_wdata_q[BUDGET_W-1:0];
      end
      if (write_run_sel) begin
        run_sel_q[word2*REG_DATA_W+:REG_DATA_W] <= exec_wdata_q & MACRO_MASK[word2*REG_DATA_W+:REG_DATA_W];
      end
      if (write_prog_sel) begin
        prog_sel_index_q <= exec_wdata_q[PROG_IDX_W-1:0];
        prog_sel_ctrl_q  <= exec_wdata_q[PROG_IDX_W+:CTRL_IDX_W];
      end
      if (write_log_sel) begin
        log_sel_q <= exec_wdata_q[CTRL_IDX_W-1:0];
      end
    end
  end

  // Repair selection. The hub gets the selection of the next cycle and its view is
  // registered here, so the macro selection of the hub has a cycle of its own and a read
  // right after a REPAIR_SEL write still sees the new macro.
  assign repair_sel_d = (exec_valid_q && exec_repair_sel_write_q) ?
      exec_wdata_q[MACRO_IDX_W-1:0] : repair_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_sel_q  <= '0;
      repair_view_q <= '0;
    end else begin
      repair_sel_q  <= repair_sel_d;
      repair_view_q <= hub_regs_repair_view;
    end
  end

  // safety build settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_sel_q <= '0;
      online_sel_q <= '0;
      online_cfg_q <= '{
          enable: '0,
          words: ONLINE_WORDS_RESET,
          interval: ONLINE_INTERVAL_RESET,
          timeout: ONLINE_TIMEOUT_RESET,
          macro_en: '0
      };
    end else if (exec_valid_q && (fail == '0)) begin
      if (write_fault_sel) begin
        fault_sel_q <= exec_wdata_q[CTRL_IDX_W-1:0];
      end
      if (write_online_sel) begin
        online_sel_q <= exec_wdata_q[CTRL_IDX_W-1:0];
      end
      if (write_online_ctrl) begin
        online_cfg_q.enable <= exec_wdata_q[CTRL_MAX-1:0] & CTRL_MASK;
      end
      if (write_online_words) begin
        online_cfg_q.words <= exec_wdata_q[WINDOW_W-1:0];
      end
      if (write_online_interval) begin
        online_cfg_q.interval <= exec_wdata_q[ONLINE_INTERVAL_W-1:0];
      end
      if (write_online_timeout) begin
        online_cfg_q.timeout <= exec_wdata_q[ONLINE_TIMEOUT_W-1:0];
      end
      if (write_online_macro) begin
        online_cfg_q.macro_en[word2*REG_DATA_W+:REG_DATA_W] <=
            exec_wdata_q & MACRO_MASK[word2*REG_DATA_W+:REG_DATA_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if (exec_valid_q) begin
      err_q <= (write_err ? (err_q & ~exec_wdata_q[ERR_W-1:0]) : err_q) | fail;
    end
  end

  // side effects, one cycle each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
      prog_wr_valid_q <= 1'b0;
      log_pop_q <= '0;
      fuse_cmd_q <= FUSE_CMD_NONE;
      safety_clear_q <= '0;
    end else begin
      start_q <= exec_valid_q && do_start;
      abort_q <= exec_valid_q && do_abort;
      prog_wr_valid_q <= exec_valid_q && do_prog_write;
      log_pop_q <= (exec_valid_q && do_log_pop) ? (CTRL_MAX'(1) << pop_ctrl) : '0;
      fuse_cmd_q <= (exec_valid_q && do_fuse_cmd) ? gmb_fuse_cmd_e'(exec_wdata_q[2:0]) : FUSE_CMD_NONE;
      safety_clear_q <= (exec_valid_q && do_safety_clear) ? (exec_wdata_q[CTRL_MAX-1:0] & CTRL_MASK) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_wr_ctrl_q  <= '0;
      prog_wr_index_q <= '0;
      prog_wr_data_q  <= '0;
    end else if (exec_valid_q && do_prog_write) begin
      prog_wr_ctrl_q <= prog_sel_ctrl_q;
      prog_wr_index_q <= prog_sel_index_q;
      prog_wr_data_q <= (prog_sel_index_q == PROG_IDX_COUNT)
          ? PROG_WORD_W'(exec_wdata_q[ELEM_CNT_W-1:0]) : exec_wdata_q;
    end
  end

  // the scheduler raises ACTIVE a few cycles after START, so START and program writes are
  // refused as RUN_ACTIVE and PROG_LOCKED until then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_guard_q <= '0;
    end else if (start_q) begin
      start_guard_q <= GUARD_W'(START_GUARD);
    end else if (start_guard_q != '0) begin
      start_guard_q <= start_guard_q - 1'b1;
    end
  end

  // response, two cycles after the accept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_host_rsp_valid <= '0;
      regs_host_rsp_error <= 1'b0;
      regs_host_rsp_rdata <= '0;
    end else begin
      regs_host_rsp_valid <= exec_valid_q ? (HOSTS'(1) << exec_host_q) : '0;
      if (exec_valid_q) begin
        regs_host_rsp_error <= (fail != '0);
        regs_host_rsp_rdata <= (fail != '0) ? '0 : read_data;
      end
    end
  end

  // outputs
  assign regs_sched_cmd = '{
          start: start_q,
          run_abort: abort_q,
          algo: run_cfg_q.algo,
          settings: '{
              row_last: row_last_q,
              row_first: row_first_q,
              walk_passes: run_cfg_q.walk_passes,
              either_down: run_cfg_q.either_down,
              col_fast: run_cfg_q.col_fast,
              bg: run_cfg_q.bg
          },
          sel: run_sel_q,
          budget: budget_q
      };
  assign regs_ctrl_prog_wr = '{
          valid: prog_wr_valid_q,
          ctrl: prog_wr_ctrl_q,
          index: prog_wr_index_q,
          data: prog_wr_data_q
      };
  assign regs_ctrl_prog_sel_ctrl = prog_sel_ctrl_q;
  assign regs_ctrl_prog_sel_index = prog_sel_index_q;
  assign regs_ctrl_log_pop = log_pop_q;
  assign regs_hub_repair_sel = repair_sel_d;
  assign regs_fuse_cmd = fuse_cmd_q;
  assign regs_online_cfg = online_cfg_q;
  assign regs_safety_clear = safety_clear_q;
  assign regs_hub_fault_sel = fault_sel_q;
  assign regs_hub_online_sel = online_sel_q;

endmodule
