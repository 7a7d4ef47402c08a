module gmb_regs_log
  import gmb_pkg::*;
  import gmb_regs_pkg::*;
#(
    parameter int unsigned NUM_CTRLS = 1,
    parameter int unsigned LOG_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    // accept stage
    input gmb_regs_req_t regs_log_req,
    input logic regs_log_load,
    input logic regs_log_accept,

    // execute stage
    output logic log_regs_hit,
    output logic [ERR_W-1:0] log_regs_fail,
    output logic log_regs_effect,
    output logic log_regs_pending,
    output logic [REG_DATA_W-1:0] log_regs_rdata,
    input logic run_log_active,

    output logic [CTRL_MAX-1:0] regs_ctrl_log_pop,
    input gmb_log_head_t [CTRL_MAX-1:0] ctrl_regs_log_head,
    input logic [CTRL_MAX-1:0] sched_regs_ctrl_busy,
    input logic [CTRL_MAX-1:0] sched_regs_ctrl_done,
    input logic [CTRL_MAX-1:0] sched_regs_ctrl_pass,

    // repair results and the fuse controller
    output logic [MACRO_IDX_W-1:0] regs_hub_repair_sel,
    input gmb_repair_view_t hub_regs_repair_view,
    input logic [MACRO_MAX-1:0] hub_regs_unrepairable,
    output gmb_fuse_cmd_e regs_fuse_cmd,
    input gmb_fuse_status_t fuse_regs_status,

    // functional error records
    output logic [CTRL_IDX_W-1:0] regs_hub_ecc_sel,
    output logic [CTRL_MAX-1:0] regs_hub_ecc_clear,
    input gmb_ecc_record_t hub_regs_ecc
);

  localparam int unsigned HEAD_WORDS = 8;
  localparam int unsigned FAIL_WORDS = HEAD_WORDS - 3;
  localparam int unsigned WDATA_W = CTRL_MAX;
  localparam int unsigned FAIL_HIGH_W = DATA_W - (FAIL_WORDS - 1) * REG_DATA_W;
  localparam logic [CTRL_MAX-1:0] CTRL_MASK = CTRL_MAX'((CTRL_MAX + 1)'(1) << NUM_CTRLS) - 1'b1;

  // one bit per register, or per word of a register array
  typedef struct packed {
    logic tdr_pop;
    logic log_sel;
    logic log_status;
    logic log_pop;
    logic [HEAD_WORDS-1:0] log_head;
    logic [CTRL_MAX-1:0] ctrl_status;
    logic repair_sel;
    logic repair_status;
    logic repair_rows;
    logic repair_cols;
    logic [MACRO_WORDS-1:0] unrepairable;
    logic fuse_cmd;
    logic fuse_status;
    logic fuse_count;
    logic ecc_sel;
    logic ecc_clear;
    logic ecc_count;
    logic ecc_event;
    logic ecc_addr;
  } gmb_log_decode_t;

  typedef logic [FAIL_WORDS-1:0][REG_DATA_W-1:0] fail_words_t;

  // execute stage
  gmb_log_decode_t decode_d;
  gmb_log_decode_t exec_decode_q;
  logic exec_valid_q;
  logic exec_write_q;
  logic exec_partial_q;
  logic [WDATA_W-1:0] exec_wdata_q;
  logic unused_wdata;
  logic [CTRL_IDX_W-1:0] exec_log_ctrl_q;

  // registers
  logic [CTRL_IDX_W-1:0] log_sel_q;
  logic [CTRL_MAX-1:0] log_pop_q;
  logic [MACRO_IDX_W-1:0] repair_sel_q;
  logic [MACRO_IDX_W-1:0] repair_sel_d;
  gmb_repair_view_t repair_view_q;
  gmb_repair_status_word_t repair_status_word;
  gmb_ecc_event_word_t ecc_event_word;
  gmb_fuse_cmd_e fuse_cmd_q;
  logic [CTRL_IDX_W-1:0] ecc_sel_q;
  logic [CTRL_MAX-1:0] ecc_clear;
  logic [CTRL_MAX-1:0] ecc_clear_q;
  logic [REG_DATA_W-1:0] rdata_q;

  // execute results
  logic [REG_DATA_W-1:0] read_data;
  logic [ERR_W-1:0] fail;
  logic do_log_pop;
  logic do_fuse_cmd;
  logic do_ecc_clear;
  logic write_log_sel;
  logic write_ecc_sel;
  logic write_repair_sel;
  logic [CTRL_IDX_W-1:0] pop_ctrl;
  gmb_log_head_t sel_head;
  gmb_log_t sel_entry;
  logic [HEAD_WORDS-1:0][REG_DATA_W-1:0] head_words;
  fail_words_t fail_words;

  // address decode, in the accept stage
  always_comb begin
    decode_d = '0;
    if (regs_log_req.log_pop) begin
      decode_d.tdr_pop = 1'b1;
    end else begin
      unique casez (regs_log_req.addr)
        REG_LOG_SEL: decode_d.log_sel = 1'b1;
        REG_LOG_STATUS: decode_d.log_status = 1'b1;
        REG_LOG_POP: decode_d.log_pop = 1'b1;
        {
          REG_LOG_HEAD0[REG_ADDR_W-1:5], 5'b???00
        } :
        decode_d.log_head[regs_log_req.addr[4:2]] = 1'b1;
        {
          REG_CTRL_STATUS0[REG_ADDR_W-1:5], 5'b???00
        } : begin
          // an absent controller's status is unmapped
          decode_d.ctrl_status[regs_log_req.addr[4:2]] =
              !ctrl_absent(regs_log_req.addr[4:2], NUM_CTRLS);
        end
        REG_REPAIR_SEL: decode_d.repair_sel = 1'b1;
        REG_REPAIR_STATUS: decode_d.repair_status = 1'b1;
        REG_REPAIR_ROWS: decode_d.repair_rows = 1'b1;
        REG_REPAIR_COLS: decode_d.repair_cols = 1'b1;
        {
          REG_UNREPAIRABLE0[REG_ADDR_W-1:4], 4'b??00
        } :
        decode_d.unrepairable[regs_log_req.addr[3:2]] = 1'b1;
        REG_FUSE_CMD: decode_d.fuse_cmd = 1'b1;
        REG_FUSE_STATUS: decode_d.fuse_status = 1'b1;
        REG_FUSE_COUNT: decode_d.fuse_count = 1'b1;
        REG_ECC_SEL: decode_d.ecc_sel = 1'b1;
        REG_ECC_CLEAR: decode_d.ecc_clear = 1'b1;
        REG_ECC_COUNT: decode_d.ecc_count = 1'b1;
        REG_ECC_EVENT: decode_d.ecc_event = 1'b1;
        REG_ECC_ADDR: decode_d.ecc_addr = 1'b1;
        default: decode_d = '0;
      endcase
    end
  end

  gmb_regs_stage #(
      .DECODE_W($bits(gmb_log_decode_t)),
      .WDATA_W (WDATA_W)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .area_stage_decode(decode_d),
      .area_stage_write(regs_log_req.write),
      .area_stage_strb_bad(regs_log_req.strb_bad),
      .area_stage_wdata(regs_log_req.wdata[WDATA_W-1:0]),
      .area_stage_load(regs_log_load),
      .area_stage_accept(regs_log_accept),
      .stage_area_valid_q(exec_valid_q),
      .stage_area_decode_q(exec_decode_q),
      .stage_area_write_q(exec_write_q),
      .stage_area_partial_q(exec_partial_q),
      .stage_area_wdata_q(exec_wdata_q)
  );

  always_ff @(posedge clk) begin
    if (regs_log_load) begin
      exec_log_ctrl_q <= regs_log_req.log_ctrl;
    end
  end

  // write data above a controller mask unused
  assign unused_wdata = ^regs_log_req.wdata[REG_DATA_W-1:WDATA_W];

  // execute
  assign sel_head = ctrl_regs_log_head[log_sel_q];
  assign sel_entry = sel_head.valid ? sel_head.entry : '0;
  assign fail_words = fail_words_t'(sel_entry.fail.fail_bits);

  always_comb begin
    head_words = '0;
    head_words[0] = {
      sel_entry.fail.walk,
      3'd0,
      sel_entry.fail.info,
      sel_entry.fail.ecc_class,
      sel_entry.fail.concurrent,
      sel_entry.fail.bg,
      sel_entry.fail.op,
      sel_entry.fail.elem,
      sel_entry.macro,
      sel_head.valid
    };
    head_words[1] = {sel_entry.fail.addr, 1'b0, sel_entry.fail.col, sel_entry.fail.row};
    head_words[2] = sel_entry.fail.stamp;
    for (int unsigned word = 0; word < FAIL_WORDS; word++) begin
      head_words[word+3] = fail_words[word];
    end
    head_words[HEAD_WORDS-1][FAIL_HIGH_W+:SYND_W] = sel_entry.fail.syndrome;
  end

  always_comb begin
    fail = '0;
    do_log_pop = 1'b0;
    do_fuse_cmd = 1'b0;
    write_log_sel = 1'b0;
    write_ecc_sel = 1'b0;
    pop_ctrl = log_sel_q;

    if (exec_decode_q.log_status || (exec_decode_q.log_head != '0) ||
        (exec_decode_q.ctrl_status != '0) || exec_decode_q.repair_status ||
        exec_decode_q.repair_rows || exec_decode_q.repair_cols ||
        (exec_decode_q.unrepairable != '0) || exec_decode_q.fuse_status ||
        exec_decode_q.fuse_count || exec_decode_q.ecc_count || exec_decode_q.ecc_event ||
        exec_decode_q.ecc_addr) begin
      fail[ERR_READ_ONLY] = exec_write_q;
    end

    // pop requested by the log TDR
    if (exec_decode_q.tdr_pop) begin
      pop_ctrl = exec_log_ctrl_q;
      if (!ctrl_regs_log_head[exec_log_ctrl_q].valid) begin
        fail[ERR_LOG_EMPTY] = 1'b1;
      end else begin
        do_log_pop = 1'b1;
      end
    end

    if (exec_decode_q.log_pop && exec_write_q) begin
      if (!sel_head.valid) begin
        fail[ERR_LOG_EMPTY] = 1'b1;
      end else begin
        do_log_pop = 1'b1;
      end
    end

    if (exec_decode_q.log_sel && exec_write_q) begin
      if (ctrl_absent(exec_wdata_q[CTRL_IDX_W-1:0], NUM_CTRLS)) begin
        fail[ERR_BAD_VALUE] = 1'b1;
      end else begin
        write_log_sel = 1'b1;
      end
    end

    if (exec_decode_q.fuse_cmd && exec_write_q) begin
      if (run_log_active) begin
        fail[ERR_RUN_ACTIVE] = 1'b1;
      end else if (fuse_regs_status.busy) begin
        fail[ERR_FUSE_BUSY] = 1'b1;
      end else if (exec_wdata_q[2:0] == FUSE_CMD_NONE || exec_wdata_q[2:0] > FUSE_CMD_VERIFY) begin
        fail[ERR_BAD_VALUE] = 1'b1;
      end else begin
        do_fuse_cmd = 1'b1;
      end
    end

    if (exec_decode_q.ecc_sel && exec_write_q) begin
      if (ctrl_absent(exec_wdata_q[CTRL_IDX_W-1:0], NUM_CTRLS)) begin
        fail[ERR_BAD_VALUE] = 1'b1;
      end else begin
        write_ecc_sel = 1'b1;
      end
    end

    write_repair_sel = exec_decode_q.repair_sel && exec_write_q;
    do_ecc_clear = exec_decode_q.ecc_clear && exec_write_q &&
        ((exec_wdata_q[CTRL_MAX-1:0] & CTRL_MASK) != '0);

    // a partial write changes nothing, the register block answers it with BAD_VALUE
    if (exec_partial_q) begin
      do_log_pop = 1'b0;
      do_fuse_cmd = 1'b0;
      write_log_sel = 1'b0;
      write_repair_sel = 1'b0;
      write_ecc_sel = 1'b0;
      do_ecc_clear = 1'b0;
    end
  end

  always_comb begin
    repair_status_word = '0;
    repair_status_word.done = repair_view_q.bira.done;
    repair_status_word.repairable = repair_view_q.bira.repairable;
    repair_status_word.row_new = repair_view_q.bira.row_new;
    repair_status_word.col_new = repair_view_q.bira.col_new;
    repair_status_word.row_en = repair_view_q.bira.alloc.row_en;
    repair_status_word.col_en = repair_view_q.bira.alloc.col_en;
    repair_status_word.loaded = repair_view_q.loaded;
    repair_status_word.not_analysed = repair_view_q.bira.not_analysed;
    repair_status_word.spare_rows = repair_view_q.spare_rows;
    repair_status_word.spare_cols = repair_view_q.spare_cols;
  end

  always_comb begin
    ecc_event_word = '0;
    ecc_event_word.valid = hub_regs_ecc.valid;
    ecc_event_word.overflow = hub_regs_ecc.overflow;
    ecc_event_word.ecc_class = hub_regs_ecc.ecc_class;
    ecc_event_word.macro = hub_regs_ecc.macro;
    ecc_event_word.syndrome = hub_regs_ecc.syndrome;
  end

  // read data, an and-or of the decoded registers
  always_comb begin
    read_data = '0;
    if (exec_decode_q.log_sel) begin
      read_data = read_data | REG_DATA_W'(log_sel_q);
    end
    if (exec_decode_q.log_status) begin
      read_data = read_data | REG_DATA_W'({sel_head.level == LOG_LEVEL_W'(LOG_DEPTH), sel_head.level});
    end
    for (int unsigned word = 0; word < HEAD_WORDS; word++) begin
      if (exec_decode_q.log_head[word]) begin
        read_data = read_data | head_words[word];
      end
    end
    for (int unsigned ctrl = 0; ctrl < CTRL_MAX; ctrl++) begin
      if (exec_decode_q.ctrl_status[ctrl]) begin
        read_data = read_data | {
          16'd0,
          ctrl_regs_log_head[ctrl].level,
          5'd0,
          sched_regs_ctrl_pass[ctrl],
          sched_regs_ctrl_done[ctrl],
          sched_regs_ctrl_busy[ctrl]
        };
      end
    end
    if (exec_decode_q.repair_sel) begin
      read_data = read_data | REG_DATA_W'(repair_sel_q);
    end
    if (exec_decode_q.repair_status) begin
      read_data = read_data | repair_status_word;
    end
    if (exec_decode_q.repair_rows) begin
      read_data = read_data | {
        2'd0, repair_view_q.bira.alloc.row_addr[1], 2'd0, repair_view_q.bira.alloc.row_addr[0]
      };
    end
    if (exec_decode_q.repair_cols) begin
      read_data = read_data | {
        8'd0, repair_view_q.bira.alloc.col_addr[1], 8'd0, repair_view_q.bira.alloc.col_addr[0]
      };
    end
    for (int unsigned word = 0; word < MACRO_WORDS; word++) begin
      if (exec_decode_q.unrepairable[word]) begin
        read_data = read_data | hub_regs_unrepairable[word*REG_DATA_W+:REG_DATA_W];
      end
    end
    if (exec_decode_q.fuse_status) begin
      read_data = read_data | {
        26'd0,
        fuse_regs_status.verify_err,
        fuse_regs_status.conflict,
        fuse_regs_status.parity_err,
        fuse_regs_status.marker,
        fuse_regs_status.loaded,
        fuse_regs_status.busy
      };
    end
    if (exec_decode_q.fuse_count) begin
      read_data = read_data | {
        fuse_regs_status.parity_errors,
        fuse_regs_status.mismatches,
        fuse_regs_status.conflicts,
        fuse_regs_status.programmed
      };
    end
    if (exec_decode_q.ecc_sel) begin
      read_data = read_data | REG_DATA_W'(ecc_sel_q);
    end
    if (exec_decode_q.ecc_count) begin
      read_data = read_data | {hub_regs_ecc.uncorrectable, hub_regs_ecc.corrected};
    end
    if (exec_decode_q.ecc_event) begin
      read_data = read_data | ecc_event_word;
    end
    if (exec_decode_q.ecc_addr) begin
      read_data = read_data | REG_DATA_W'(hub_regs_ecc.addr);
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
      log_sel_q <= '0;
    end else if (exec_valid_q && write_log_sel) begin
      log_sel_q <= exec_wdata_q[CTRL_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_sel_q <= '0;
    end else if (exec_valid_q && write_ecc_sel) begin
      ecc_sel_q <= exec_wdata_q[CTRL_IDX_W-1:0];
    end
  end

  // Repair selection. The hub gets the selection of the next cycle and its view is
  // registered here, so the macro selection of the hub has a cycle of its own and a read
  // right after a REPAIR_SEL write still sees the new macro.
  assign repair_sel_d = (exec_valid_q && write_repair_sel) ?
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

  // The clear leaves in its execute cycle, so that a read executed in that cycle shows exactly
  // the events that it removes. Its registered copy only holds off the next access.
  assign ecc_clear = (exec_valid_q && do_ecc_clear) ? (exec_wdata_q[CTRL_MAX-1:0] & CTRL_MASK) : '0;

  // side effects, one cycle each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_pop_q   <= '0;
      fuse_cmd_q  <= FUSE_CMD_NONE;
      ecc_clear_q <= '0;
    end else begin
      log_pop_q <= (exec_valid_q && do_log_pop) ? (CTRL_MAX'(1) << pop_ctrl) : '0;
      fuse_cmd_q <= (exec_valid_q && do_fuse_cmd) ? gmb_fuse_cmd_e'(exec_wdata_q[2:0]) : FUSE_CMD_NONE;
      ecc_clear_q <= ecc_clear;
    end
  end

  // outputs
  assign log_regs_hit = (exec_decode_q != '0);
  assign log_regs_fail = fail;
  assign log_regs_effect = exec_valid_q && (do_log_pop || do_fuse_cmd || do_ecc_clear);
  assign log_regs_pending = (log_pop_q != '0) || (fuse_cmd_q != FUSE_CMD_NONE) || (ecc_clear_q != '0);
  assign log_regs_rdata = rdata_q;

  assign regs_ctrl_log_pop = log_pop_q;
  assign regs_hub_repair_sel = repair_sel_d;
  assign regs_fuse_cmd = fuse_cmd_q;
  assign regs_hub_ecc_sel = ecc_sel_q;
  assign regs_hub_ecc_clear = ecc_clear;

endmodule
