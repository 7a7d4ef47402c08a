module gmb_regs_run
  import gmb_pkg::*;
  import gmb_regs_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter int unsigned NUM_CTRLS = 1,
    parameter int unsigned LOG_DEPTH = 64,
    parameter int unsigned LINK_STAGES = 1,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = 16'hFFFF,
    parameter bit SAFETY_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // accept stage
    input gmb_regs_req_t regs_run_req,
    input logic regs_run_load,
    input logic regs_run_accept,

    // execute stage
    output logic run_regs_hit,
    output logic [ERR_W-1:0] run_regs_fail,
    output logic run_regs_effect,
    output logic run_regs_pending,
    output logic [REG_DATA_W-1:0] run_regs_rdata,
    input logic [ERR_W-1:0] regs_run_fail,
    output logic run_regs_active,

    output gmb_run_cmd_t regs_sched_cmd,
    input gmb_run_status_t sched_regs_status,
    output gmb_prog_wr_t regs_ctrl_prog_wr,
    output logic [CTRL_IDX_W-1:0] regs_ctrl_prog_sel_ctrl,
    output logic [PROG_IDX_W-1:0] regs_ctrl_prog_sel_index,
    input logic [PROG_WORD_W-1:0] ctrl_regs_prog_rdata,
    input logic fuse_regs_busy,
    input logic hub_regs_powerup_due
);

  localparam int unsigned ELEM_OP_COUNT_LSB = 5;
  localparam int unsigned START_GUARD = 3;
  localparam int unsigned GUARD_W = 2;
  localparam logic [PROG_IDX_W-1:0] PROG_IDX_COUNT = 4'd8;
  localparam logic [REG_DATA_W-1:0] REG_RUN_RANGE_RESET = 32'h3FFF_0000;
  localparam logic [MACRO_MAX-1:0] MACRO_MASK = MACRO_MAX'((MACRO_MAX + 1)'(1) << NUM_MACROS) - 1'b1;
  localparam logic [REG_DATA_W-1:0] CONFIG_VALUE = {
    4'd0, 4'(LINK_STAGES), 8'(LOG_DEPTH), 3'd0, SAFETY_BUILD, 4'(NUM_CTRLS), 8'(NUM_MACROS)
  };
  localparam logic [REG_DATA_W-1:0] VERSION_VALUE = {16'(VERSION_MAJOR), 16'(VERSION_MINOR)};

  typedef struct packed {
    gmb_ecc_mode_e ecc;
    logic either_down;
    logic col_fast;
    logic [WALK_W-1:0] walk_passes;
    gmb_bg_e bg;
    gmb_algo_e algo;
  } gmb_run_cfg_t;

  localparam int unsigned RUN_CFG_W = $bits(gmb_run_cfg_t);

  // one bit per register, or per word of a register array
  typedef struct packed {
    logic id;
    logic configuration;
    logic version;
    logic run_ctrl;
    logic run_cfg;
    logic run_range;
    logic budget;
    logic [MACRO_WORDS-1:0] run_sel;
    logic run_status;
    logic run_cycles;
    logic err;
    logic [MACRO_WORDS-1:0] macro_done;
    logic [MACRO_WORDS-1:0] macro_fail;
    logic prog_sel;
    logic prog_data;
  } gmb_run_decode_t;

  // execute stage
  gmb_run_decode_t decode_d;
  gmb_run_decode_t exec_decode_q;
  logic exec_valid_q;
  logic exec_write_q;
  logic exec_partial_q;
  logic [REG_DATA_W-1:0] exec_wdata_q;
  logic unused_log_ctrl;

  // registers
  gmb_run_cfg_t run_cfg_q;
  logic [ROW_W-1:0] row_first_q;
  logic [ROW_W-1:0] row_last_q;
  logic [BUDGET_W-1:0] budget_q;
  logic [MACRO_MAX-1:0] run_sel_q;
  logic [ERR_W-1:0] err_q;
  logic [PROG_IDX_W-1:0] prog_sel_index_q;
  logic [CTRL_IDX_W-1:0] prog_sel_ctrl_q;
  logic [GUARD_W-1:0] start_guard_q;
  logic start_q;
  logic abort_q;
  logic prog_wr_valid_q;
  logic [CTRL_IDX_W-1:0] prog_wr_ctrl_q;
  logic [PROG_IDX_W-1:0] prog_wr_index_q;
  logic [PROG_WORD_W-1:0] prog_wr_data_q;
  logic [REG_DATA_W-1:0] rdata_q;

  // execute results
  logic [REG_DATA_W-1:0] read_data;
  logic [ERR_W-1:0] fail;
  logic do_start;
  logic do_abort;
  logic do_prog_write;
  logic write_run_cfg;
  logic write_run_range;
  logic write_budget;
  logic [MACRO_WORDS-1:0] write_run_sel;
  logic write_err;
  logic write_prog_sel;
  logic run_active;
  logic run_starting;
  logic range_bad;
  gmb_dir_e wdata_dir;
  logic [OP_CNT_W-1:0] wdata_op_count;
  gmb_run_cfg_t wdata_run_cfg;

  // address decode, in the accept stage
  always_comb begin
    decode_d = '0;
    if (!regs_run_req.log_pop) begin
      unique casez (regs_run_req.addr)
        REG_ID: decode_d.id = 1'b1;
        REG_CONFIG: decode_d.configuration = 1'b1;
        REG_VERSION: decode_d.version = 1'b1;
        REG_RUN_CTRL: decode_d.run_ctrl = 1'b1;
        REG_RUN_CFG: decode_d.run_cfg = 1'b1;
        REG_RUN_RANGE: decode_d.run_range = 1'b1;
        REG_BUDGET: decode_d.budget = 1'b1;
        {REG_RUN_SEL0[REG_ADDR_W-1:4], 4'b??00} : decode_d.run_sel[regs_run_req.addr[3:2]] = 1'b1;
        REG_RUN_STATUS: decode_d.run_status = 1'b1;
        REG_RUN_CYCLES: decode_d.run_cycles = 1'b1;
        REG_ERR: decode_d.err = 1'b1;
        {
          REG_MACRO_DONE0[REG_ADDR_W-1:4], 4'b??00
        } :
        decode_d.macro_done[regs_run_req.addr[3:2]] = 1'b1;
        {
          REG_MACRO_FAIL0[REG_ADDR_W-1:4], 4'b??00
        } :
        decode_d.macro_fail[regs_run_req.addr[3:2]] = 1'b1;
        REG_PROG_SEL: decode_d.prog_sel = 1'b1;
        REG_PROG_DATA: decode_d.prog_data = 1'b1;
        default: decode_d = '0;
      endcase
    end
  end

  gmb_regs_stage #(
      .DECODE_W($bits(gmb_run_decode_t)),
      .WDATA_W (REG_DATA_W)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .area_stage_decode(decode_d),
      .area_stage_write(regs_run_req.write),
      .area_stage_strb_bad(regs_run_req.strb_bad),
      .area_stage_wdata(regs_run_req.wdata),
      .area_stage_load(regs_run_load),
      .area_stage_accept(regs_run_accept),
      .stage_area_valid_q(exec_valid_q),
      .stage_area_decode_q(exec_decode_q),
      .stage_area_write_q(exec_write_q),
      .stage_area_partial_q(exec_partial_q),
      .stage_area_wdata_q(exec_wdata_q)
  );

  // a log pop of the TDR is executed by the log area
  assign unused_log_ctrl = ^regs_run_req.log_ctrl;

  // execute
  assign run_starting = start_q || (start_guard_q != '0);
  assign run_active = sched_regs_status.active || run_starting;
  assign range_bad = row_first_q > row_last_q;
  assign wdata_dir = gmb_dir_e'(exec_wdata_q[1:0]);
  assign wdata_op_count = exec_wdata_q[ELEM_OP_COUNT_LSB+:OP_CNT_W];
  assign wdata_run_cfg = gmb_run_cfg_t'(exec_wdata_q[RUN_CFG_W-1:0]);

  always_comb begin
    fail = '0;
    do_start = 1'b0;
    do_abort = 1'b0;
    do_prog_write = 1'b0;
    write_run_cfg = 1'b0;
    write_prog_sel = 1'b0;

    if (exec_decode_q.id || exec_decode_q.configuration || exec_decode_q.version ||
        exec_decode_q.run_status ||
        exec_decode_q.run_cycles || (exec_decode_q.macro_done != '0) ||
        (exec_decode_q.macro_fail != '0)) begin
      fail[ERR_READ_ONLY] = exec_write_q;
    end

    if (exec_decode_q.run_ctrl && exec_write_q) begin
      if (exec_wdata_q[1]) begin
        do_abort = run_active;
      end else if (exec_wdata_q[0]) begin
        if (run_active || hub_regs_powerup_due) begin
          fail[ERR_RUN_ACTIVE] = 1'b1;
        end else if (fuse_regs_busy) begin
          fail[ERR_FUSE_BUSY] = 1'b1;
        end else if (range_bad) begin
          fail[ERR_BAD_VALUE] = 1'b1;
        end else begin
          do_start = 1'b1;
        end
      end
    end

    if (exec_decode_q.run_cfg && exec_write_q) begin
      if (wdata_run_cfg.bg > BG_WALK0) begin
        fail[ERR_BAD_VALUE] = 1'b1;
      end else begin
        write_run_cfg = 1'b1;
      end
    end

    if (exec_decode_q.prog_sel && exec_write_q) begin
      if (ctrl_absent(exec_wdata_q[PROG_IDX_W+:CTRL_IDX_W], NUM_CTRLS)) begin
        fail[ERR_BAD_VALUE] = 1'b1;
      end else begin
        write_prog_sel = 1'b1;
      end
    end

    if (exec_decode_q.prog_data && exec_write_q) begin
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

    write_run_range = exec_decode_q.run_range && exec_write_q;
    write_budget = exec_decode_q.budget && exec_write_q;
    write_run_sel = exec_write_q ? exec_decode_q.run_sel : '0;
    write_err = exec_decode_q.err && exec_write_q;

    // a partial write changes nothing, the register block answers it with BAD_VALUE
    if (exec_partial_q) begin
      do_start = 1'b0;
      do_abort = 1'b0;
      do_prog_write = 1'b0;
      write_run_cfg = 1'b0;
      write_run_range = 1'b0;
      write_budget = 1'b0;
      write_run_sel = '0;
      write_err = 1'b0;
      write_prog_sel = 1'b0;
    end
  end

  // read data, an and-or of the decoded registers
  always_comb begin
    read_data = '0;
    if (exec_decode_q.id) begin
      read_data = read_data | REG_ID_VALUE;
    end
    if (exec_decode_q.configuration) begin
      read_data = read_data | CONFIG_VALUE;
    end
    if (exec_decode_q.version) begin
      read_data = read_data | VERSION_VALUE;
    end
    if (exec_decode_q.run_cfg) begin
      read_data = read_data | REG_DATA_W'(run_cfg_q);
    end
    if (exec_decode_q.run_range) begin
      read_data = read_data | {2'b00, row_last_q, 2'b00, row_first_q};
    end
    if (exec_decode_q.budget) begin
      read_data = read_data | REG_DATA_W'(budget_q);
    end
    if (exec_decode_q.run_status) begin
      read_data = read_data | {
        sched_regs_status.ctrl_busy,
        sched_regs_status.ctrl_pass,
        sched_regs_status.ctrl_done,
        5'd0,
        sched_regs_status.aborted,
        sched_regs_status.stopped,
        sched_regs_status.active
      };
    end
    if (exec_decode_q.run_cycles) begin
      read_data = read_data | sched_regs_status.cycles;
    end
    if (exec_decode_q.err) begin
      read_data = read_data | REG_DATA_W'(err_q);
    end
    for (int unsigned word = 0; word < MACRO_WORDS; word++) begin
      if (exec_decode_q.run_sel[word]) begin
        read_data = read_data | run_sel_q[word*REG_DATA_W+:REG_DATA_W];
      end
      if (exec_decode_q.macro_done[word]) begin
        read_data = read_data | sched_regs_status.macro_done[word*REG_DATA_W+:REG_DATA_W];
      end
      if (exec_decode_q.macro_fail[word]) begin
        read_data = read_data | sched_regs_status.macro_fail[word*REG_DATA_W+:REG_DATA_W];
      end
    end
    if (exec_decode_q.prog_sel) begin
      read_data = read_data | REG_DATA_W'({prog_sel_ctrl_q, prog_sel_index_q});
    end
    if (exec_decode_q.prog_data) begin
      if (prog_sel_index_q == PROG_IDX_COUNT) begin
        read_data = read_data | REG_DATA_W'(ctrl_regs_prog_rdata[ELEM_CNT_W-1:0]);
      end else if (prog_sel_index_q < PROG_IDX_COUNT) begin
        read_data = read_data | ctrl_regs_prog_rdata;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (exec_valid_q) begin
      rdata_q <= exec_write_q ? '0 : read_data;
    end
  end

  // register state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cfg_q <= '0;
      row_first_q <= '0;
      row_last_q <= ROW_W'(REG_RUN_RANGE_RESET >> 16);
      budget_q <= BUDGET_RESET;
      prog_sel_index_q <= '0;
      prog_sel_ctrl_q <= '0;
    end else if (exec_valid_q) begin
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
      if (write_prog_sel) begin
        prog_sel_index_q <= exec_wdata_q[PROG_IDX_W-1:0];
        prog_sel_ctrl_q  <= exec_wdata_q[PROG_IDX_W+:CTRL_IDX_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_sel_q <= '0;
    end else if (exec_valid_q) begin
      for (int unsigned word = 0; word < MACRO_WORDS; word++) begin
        if (write_run_sel[word]) begin
          run_sel_q[word*REG_DATA_W+:REG_DATA_W] <= exec_wdata_q & MACRO_MASK[word*REG_DATA_W+:REG_DATA_W];
        end
      end
    end
  end

  // every failed access sets its bit, here or in the other areas
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if (exec_valid_q) begin
      err_q <= (write_err ? (err_q & ~exec_wdata_q[ERR_W-1:0]) : err_q) | regs_run_fail;
    end
  end

  // side effects, one cycle each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
      prog_wr_valid_q <= 1'b0;
    end else begin
      start_q <= exec_valid_q && do_start;
      abort_q <= exec_valid_q && do_abort;
      prog_wr_valid_q <= exec_valid_q && do_prog_write;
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

  // outputs
  assign run_regs_hit = (exec_decode_q != '0);
  assign run_regs_fail = fail;
  assign run_regs_effect = exec_valid_q && (do_start || do_abort || do_prog_write);
  assign run_regs_pending = start_q || abort_q || prog_wr_valid_q;
  assign run_regs_rdata = rdata_q;
  assign run_regs_active = run_active;

  assign regs_sched_cmd = '{
          start: start_q,
          run_abort: abort_q,
          algo: run_cfg_q.algo,
          settings: '{
              ecc: run_cfg_q.ecc,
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

endmodule
