module tb_bira
  import gmb_pkg::*;
#(
    parameter int unsigned ARMS = 7,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned SPARE_COLS = 2,
    parameter int unsigned WIDTH = 144,
    parameter int unsigned DEPTH = 1536,
    parameter int unsigned COL_MUX_LOG2 = 3
) (
    input logic clk,
    input logic rst_n,

    input logic run_en,
    input logic run_clear,
    input logic run_abort,
    input logic finish,
    input logic not_analysed,

    input logic fail_valid,
    input logic [ROW_W-1:0] fail_row,
    input logic [DATA_W-1:0] fail_bits,
    input logic [31:0] fail_junk,

    input logic [SPARE_MAX-1:0] in_use_row_en,
    input logic [SPARE_MAX-1:0][ROW_W-1:0] in_use_row_addr,
    input logic [SPARE_MAX-1:0] in_use_col_en,
    input logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] in_use_col_addr,

    output logic done,
    output logic result_not_analysed,
    output logic repairable,
    output logic [SPARE_MAX-1:0] row_new,
    output logic [SPARE_MAX-1:0] col_new,
    output logic [SPARE_MAX-1:0] alloc_row_en,
    output logic [SPARE_MAX-1:0][ROW_W-1:0] alloc_row_addr,
    output logic [SPARE_MAX-1:0] alloc_col_en,
    output logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] alloc_col_addr,

    output logic [ARMS-1:0][15:0] arm_hits,
    output logic [15:0] accept_count,

    output logic [ 1:0] cfg_spare_rows,
    output logic [ 1:0] cfg_spare_cols,
    output logic [ 7:0] cfg_width,
    output logic [15:0] cfg_row_count
);

  localparam gmb_macro_cfg_t CFG = '{
      ctrl: '0,
      depth: DEPTH_W'(DEPTH),
      width: WIDTH_W'(WIDTH),
      data_width: '0,
      col_mux_log2: COL_MUX_LOG2_W'(COL_MUX_LOG2),
      spare_rows: SPARE_CNT_W'(SPARE_ROWS),
      spare_cols: SPARE_CNT_W'(SPARE_COLS),
      read_latency: RL_W'(2),
      ports: PORTS_W'(1),
      weight: WEIGHT_W'(1),
      weight_concurrent: WEIGHT_W'(1),
      powerup: 1'b0,
      rank: '0,
      scramble: '0
  };

  gmb_fail_t   fail;
  gmb_repair_t in_use;
  gmb_bira_t   result;

  // the fields the analyzer does not read carry noise
  always_comb begin
    fail = '0;
    fail.stamp = fail_junk;
    fail.addr = ADDR_W'(fail_junk);
    fail.col = fail_junk[COL_W-1:0];
    fail.elem = fail_junk[ELEM_IDX_W-1:0];
    fail.op = fail_junk[OP_IDX_W-1:0];
    fail.walk = fail_junk[WALK_W-1:0];
    fail.concurrent = fail_junk[WALK_W];
    fail.syndrome = fail_junk[31-:SYND_W];
    fail.ecc_class = gmb_ecc_class_e'(fail_junk[21:20]);
    fail.info = fail_junk[19];
    fail.row = fail_row;
    fail.fail_bits = fail_bits;
    in_use.row_en = in_use_row_en;
    in_use.row_addr = in_use_row_addr;
    in_use.col_en = in_use_col_en;
    in_use.col_addr = in_use_col_addr;
  end

  gmb_bira #(
      .CFG(CFG)
  ) u_bira (
      .clk(clk),
      .rst_n(rst_n),
      .wrap_bira_run_en(run_en),
      .wrap_bira_run_clear(run_clear),
      .wrap_bira_abort(run_abort),
      .wrap_bira_finish(finish),
      .wrap_bira_not_analysed(not_analysed),
      .lane_bira_fail_valid(fail_valid),
      .lane_bira_fail(fail),
      .seg_bira_in_use(in_use),
      .bira_wrap_result(result)
  );

  assign done = result.done;
  assign result_not_analysed = result.not_analysed;
  assign repairable = result.repairable;
  assign row_new = result.row_new;
  assign col_new = result.col_new;
  assign alloc_row_en = result.alloc.row_en;
  assign alloc_row_addr = result.alloc.row_addr;
  assign alloc_col_en = result.alloc.col_en;
  assign alloc_col_addr = result.alloc.col_addr;

  // The loop keeps summaries of its table and the head's matches against it in registers.
  // Each cycle they are compared here with the same values worked out from the table.
  localparam int unsigned ENTRIES = (SPARE_ROWS == 0) ? SPARE_COLS : SPARE_ROWS * (1 + SPARE_COLS);
  localparam int unsigned ENTRY_N = (ENTRIES == 0) ? 1 : ENTRIES;
  localparam int unsigned COLUMN_N = (ENTRIES * SPARE_COLS == 0) ? 1 : ENTRIES * SPARE_COLS;
  localparam int unsigned FILL_N = (ENTRY_N < 3) ? 3 : ENTRY_N;

  logic cleared;

  // the free spares are known from the first START on
  always @(negedge clk) begin
    if (!rst_n) begin
      cleared <= 1'b0;
    end else if (cleared) begin
      check_summaries();
    end else if (run_clear) begin
      cleared <= 1'b1;
    end
  end

  task automatic check_summaries();
    int unsigned rows_left;
    int unsigned cols_left;
    rows_left = $countones(u_bira.u_loop.row_open_q);
    cols_left = $countones(u_bira.u_loop.col_open_q);
    if (u_bira.u_loop.row_open_q != (u_bira.row_free & ~u_bira.u_loop.new_row_en_q)) begin
      $error("analyzer summary: free rows %b, expected %b", u_bira.u_loop.row_open_q,
             u_bira.row_free & ~u_bira.u_loop.new_row_en_q);
    end
    if (u_bira.u_loop.col_open_q != (u_bira.col_free & ~u_bira.u_loop.new_col_en_q)) begin
      $error("analyzer summary: free columns %b, expected %b", u_bira.u_loop.col_open_q,
             u_bira.col_free & ~u_bira.u_loop.new_col_en_q);
    end
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      logic [COLUMN_N-1:0] cols;
      logic live;
      logic two;
      logic over;
      logic fatal;
      logic must_row;
      cols = u_bira.u_loop.entry_cols_q[entry];
      live = u_bira.u_loop.entry_must_q[entry] || (cols != '0);
      two = $countones(cols) >= 2;
      over = live && !u_bira.u_loop.entry_must_q[entry] && ($countones(cols) > cols_left);
      fatal = live && u_bira.u_loop.entry_no_row_q[entry] &&
          (u_bira.u_loop.entry_must_q[entry] || over);
      must_row = live && !u_bira.u_loop.entry_no_row_q[entry] &&
          (u_bira.u_loop.entry_must_q[entry] || over);
      if ({u_bira.u_loop.entry_live_q[entry], u_bira.u_loop.entry_two_q[entry],
           u_bira.u_loop.scan_fatal_q[entry], u_bira.u_loop.scan_row_q[entry]} !=
          {live, two, fatal, must_row}) begin
        $error("analyzer summary: entry %0d live, two, fatal, must row %b%b%b%b, expected %b%b%b%b",
               entry, u_bira.u_loop.entry_live_q[entry], u_bira.u_loop.entry_two_q[entry],
               u_bira.u_loop.scan_fatal_q[entry], u_bira.u_loop.scan_row_q[entry], live, two,
               fatal, must_row);
      end
      if (u_bira.u_loop.head_row_match_q[entry] !=
          (u_bira.u_loop.entry_row_q[entry] == u_bira.head.row)) begin
        $error("analyzer head match: entry %0d row", entry);
      end
    end
    for (int unsigned column = 0; column < COLUMN_N; column++) begin
      int unsigned count;
      logic no_row;
      logic [FILL_N-1:0] fill;
      count  = 0;
      no_row = 1'b0;
      for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
        if (u_bira.u_loop.entry_cols_q[entry][column]) begin
          count++;
          no_row = no_row || u_bira.u_loop.entry_no_row_q[entry];
        end
      end
      for (int unsigned index = 0; index < FILL_N; index++) begin
        fill[index] = count > index;
      end
      if (u_bira.u_loop.column_fill_q[column] != fill ||
          u_bira.u_loop.column_no_row_q[column] != no_row ||
          u_bira.u_loop.scan_col_q[column] != ((count != 0) && ((count > rows_left) || no_row)) ||
          u_bira.u_loop.column_at_rows_q[column] != ((count != 0) && (count >= rows_left))) begin
        $error("analyzer summary: list position %0d of %0d entries, fill %b, no row %b, scan %b",
               column, count, u_bira.u_loop.column_fill_q[column],
               u_bira.u_loop.column_no_row_q[column], u_bira.u_loop.scan_col_q[column]);
      end
      for (int unsigned index = 0; index < 2; index++) begin
        if (u_bira.u_loop.head_col_match_q[index][column] !=
            (u_bira.u_loop.column_q[column] == u_bira.head.bit_idx[index])) begin
          $error("analyzer head match: bit %0d against list position %0d", index, column);
        end
      end
    end
    for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
      if (u_bira.u_loop.head_row_spare_q[slot] !=
          (u_bira.u_loop.new_row_addr_q[slot] == u_bira.head.row)) begin
        $error("analyzer head match: spare row %0d", slot);
      end
      for (int unsigned index = 0; index < 2; index++) begin
        if (u_bira.u_loop.head_col_spare_q[index][slot] !=
            (u_bira.u_loop.new_col_addr_q[slot] == u_bira.head.bit_idx[index])) begin
          $error("analyzer head match: bit %0d against spare column %0d", index, slot);
        end
      end
    end
  endtask

  // Cycles in which the loop declares the macro unrepairable, by arm: a must-repair row or
  // column of the head without a spare of its kind, a fatal entry found while a head waits
  // or while the queue is empty, a must-repair row found without a row, and a full table.
  logic head_miss;
  logic scan_turn;
  logic [ARMS-1:0] arm;

  assign head_miss = u_bira.u_loop.queue_loop_valid && !u_bira.u_loop.unrep_q &&
      !u_bira.u_loop.head_drop && !u_bira.u_loop.head_fatal && !u_bira.u_loop.head_fit;
  assign scan_turn = head_miss && !u_bira.u_loop.head_must_row &&
      (u_bira.u_loop.head_must_col == '0);

  always_comb begin
    arm = '0;
    arm[0] = head_miss && u_bira.u_loop.head_must_row && !u_bira.u_loop.rows_one;
    arm[1] = head_miss && !u_bira.u_loop.head_must_row && u_bira.u_loop.head_must_col[0] &&
        !u_bira.u_loop.cols_one;
    arm[2] = head_miss && !u_bira.u_loop.head_must_row && !u_bira.u_loop.head_must_col[0] &&
        u_bira.u_loop.head_must_col[1] && !u_bira.u_loop.cols_one;
    arm[3] = scan_turn && u_bira.u_loop.scan_fatal;
    arm[4] = !u_bira.u_loop.queue_loop_valid && !u_bira.u_loop.unrep_q &&
        u_bira.u_loop.bira_loop_idle_en && u_bira.u_loop.scan_fatal;
    arm[5] = !u_bira.u_loop.queue_loop_valid && !u_bira.u_loop.unrep_q &&
        u_bira.u_loop.bira_loop_idle_en && !u_bira.u_loop.scan_fatal &&
        u_bira.u_loop.scan_row_any && !u_bira.u_loop.rows_one;
    arm[6] = scan_turn && !u_bira.u_loop.scan_fatal && !u_bira.u_loop.scan_row_any &&
        !u_bira.u_loop.scan_col_any;
  end

  // fails the analyzer has taken since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_count <= '0;
    end else if (u_bira.fail_accept && (accept_count != '1)) begin
      accept_count <= accept_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_hits <= '0;
    end else begin
      for (int unsigned index = 0; index < ARMS; index++) begin
        if (arm[index] && (arm_hits[index] != '1)) begin
          arm_hits[index] <= arm_hits[index] + 1'b1;
        end
      end
    end
  end

  // The loop has no unrepairable arm for a must-repair found by the scan while a head waits,
  // nor for a column found without a free column. These are the facts it rests on.
  always @(negedge clk) begin
    if (rst_n && scan_turn && !(u_bira.u_loop.rows_one && u_bira.u_loop.cols_one)) begin
      $error("analyzer: a head reaches the scan with rows %b and columns %b free",
             u_bira.u_loop.row_open_q, u_bira.u_loop.col_open_q);
    end
    if (rst_n && u_bira.u_loop.scan_col_any && !u_bira.u_loop.scan_fatal &&
        !u_bira.u_loop.scan_row_any && !u_bira.u_loop.cols_one) begin
      $error("analyzer: a must-repair column without a free column and no entry over the columns");
    end
  end

  assign cfg_spare_rows = 2'(SPARE_ROWS);
  assign cfg_spare_cols = 2'(SPARE_COLS);
  assign cfg_width = 8'(WIDTH);
  assign cfg_row_count = 16'(cfg_rows(CFG));

endmodule
