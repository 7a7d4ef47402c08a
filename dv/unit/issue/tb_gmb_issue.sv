`ifndef GMB_ISSUE_TABLE
`define GMB_ISSUE_TABLE gmb_table_small_pkg
`endif

module tb_gmb_issue;
  import gmb_pkg::*;
  import `GMB_ISSUE_TABLE::*;

  localparam int unsigned RUN_CYCLE_LIMIT = 400_000;

  logic clk;
  logic rst_n;
  logic run_en;
  logic run_clear;
  logic lane_abort;
  logic [NUM_MACROS-1:0] lane_start;
  gmb_prog_t prog;
  gmb_settings_t settings;
  gmb_issue_t [NUM_MACROS-1:0] issue_op;
  logic [NUM_MACROS-1:0] issue_busy;
  logic [NUM_MACROS-1:0] issue_last;
  logic [NUM_MACROS-1:0][DATA_W-1:0] data_word;
  logic [NUM_MACROS-1:0][DATA_W-1:0] cread_word;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_lane
    gmb_issue #(
        .CFG(MACRO_CFG[macro])
    ) u_issue (
        .clk(clk),
        .rst_n(rst_n),
        .run_en(run_en),
        .run_clear(run_clear),
        .lane_start(lane_start[macro]),
        .lane_abort(lane_abort),
        .prog(prog),
        .settings(settings),
        .issue_lane_op(issue_op[macro]),
        .issue_lane_busy(issue_busy[macro]),
        .issue_lane_last(issue_last[macro])
    );

    gmb_data_gen #(
        .CFG(MACRO_CFG[macro])
    ) u_data_gen (
        .data_row(issue_op[macro].row),
        .data_col(issue_op[macro].col),
        .data_bg(issue_op[macro].bg),
        .data_walk(issue_op[macro].walk),
        .data_invert(issue_op[macro].invert),
        .data_coded(1'b0),
        .data_word(data_word[macro])
    );

    gmb_data_gen #(
        .CFG(MACRO_CFG[macro])
    ) u_cread_data (
        .data_row(issue_op[macro].next_row),
        .data_col(issue_op[macro].next_col),
        .data_bg(issue_op[macro].bg),
        .data_walk(issue_op[macro].walk),
        .data_invert(issue_op[macro].cread_invert),
        .data_coded(1'b0),
        .data_word(cread_word[macro])
    );
  end

  // case line: macro, element count, eight element words, bg, walk passes, col fast,
  // either down, first row, last row, percent of clk cycles without run_en, abort offset
  /* verilator lint_off UNUSEDSIGNAL */
  int case_file;
  int trace_file;
  string case_path;
  string trace_path;
  int fields;
  int macro;
  int elem_count;
  logic [PROG_WORD_W-1:0] words[PROG_ELEMS];
  int bg;
  int walk_passes;
  int col_fast;
  int either_down;
  int row_first;
  int row_last;
  int gap;
  int abort_at;
  int case_index;
  int run_cycle;
  int start_cycle;
  int offset;
  bit finished;
  bit seen_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic idle_clk(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      run_en = 1'b0;
      lane_start = '0;
      lane_abort = 1'b0;
      run_clear = 1'b0;
    end
  endtask

  task automatic log_cycle();
    gmb_issue_t op;
    op = issue_op[macro];
    if (offset == 1) begin
      $fdisplay(trace_file, "%0d %0d %0d -", offset, issue_last[macro], op.valid);
    end else if (!op.valid) begin
      $fdisplay(trace_file, "%0d %0d 0 %0d", offset, issue_last[macro], op.elem);
    end else if (!op.cread) begin
      $fdisplay(trace_file, "%0d %0d 1 %0d %0d %0d %0d %0d %0d %0d %0d %0d %0h -", offset,
                issue_last[macro], op.elem, op.op, op.walk, op.bg, op.write, op.invert, op.row,
                op.col, op.addr, data_word[macro]);
    end else begin
      $fdisplay(trace_file, "%0d %0d 1 %0d %0d %0d %0d %0d %0d %0d %0d %0d %0h %0d %0d %0d %0h",
                offset, issue_last[macro], op.elem, op.op, op.walk, op.bg, op.write, op.invert,
                op.row, op.col, op.addr, data_word[macro], op.next_row, op.next_col, op.next_addr,
                cread_word[macro]);
    end
  endtask

  initial begin
    if (!$value$plusargs("cases=%s", case_path) || !$value$plusargs("trace=%s", trace_path)) begin
      $fatal(1, "tb_gmb_issue: +cases= and +trace= are required");
    end
    case_file  = $fopen(case_path, "r");
    trace_file = $fopen(trace_path, "w");
    if (case_file == 0 || trace_file == 0)
      $fatal(1, "tb_gmb_issue: cannot open the case or trace file");

    rst_n = 1'b0;
    run_en = 1'b0;
    run_clear = 1'b0;
    lane_abort = 1'b0;
    lane_start = '0;
    prog = '0;
    settings = '0;
    idle_clk(3);
    rst_n = 1'b1;
    idle_clk(2);

    case_index = 0;
    while (!$feof(
        case_file
    )) begin
      fields = $fscanf(
          case_file,
          "%d %d %h %h %h %h %h %h %h %h %d %d %d %d %d %d %d %d\n",
          macro,
          elem_count,
          words[0],
          words[1],
          words[2],
          words[3],
          words[4],
          words[5],
          words[6],
          words[7],
          bg,
          walk_passes,
          col_fast,
          either_down,
          row_first,
          row_last,
          gap,
          abort_at
      );
      if (fields != 18) $fatal(1, "tb_gmb_issue: case %0d has %0d fields", case_index, fields);

      prog.elem_count = ELEM_CNT_W'(elem_count);
      for (int elem = 0; elem < PROG_ELEMS; elem++) prog.elems[elem] = gmb_elem_t'(words[elem]);
      settings = '0;
      settings.bg = gmb_bg_e'(bg);
      settings.walk_passes = WALK_W'(walk_passes);
      settings.col_fast = col_fast[0];
      settings.either_down = either_down[0];
      settings.row_first = ROW_W'(row_first);
      settings.row_last = ROW_W'(row_last);

      @(negedge clk);
      run_clear = 1'b1;
      idle_clk(2);

      $fdisplay(trace_file, "case %0d", case_index);
      run_cycle = 0;
      start_cycle = 3;
      finished = 1'b0;
      seen_busy = 1'b0;
      while (!finished) begin
        @(negedge clk);
        run_en = $urandom_range(99) >= gap;
        lane_start = '0;
        lane_abort = 1'b0;
        if (run_en) begin
          offset = run_cycle - start_cycle;
          if (offset == 0) lane_start[macro] = 1'b1;
          if (abort_at != 0 && offset == abort_at) begin
            lane_abort = 1'b1;
            $fdisplay(trace_file, "abort %0d", offset);
          end else if (offset > 0 && issue_busy[macro]) begin
            seen_busy = 1'b1;
            log_cycle();
          end else if (offset > 0) begin
            if (!seen_busy && abort_at == 0)
              $fatal(1, "tb_gmb_issue: case %0d lane never busy", case_index);
            $fdisplay(trace_file, "end %0d", offset);
            finished = 1'b1;
          end
          if (offset < 0 && issue_busy != '0) begin
            $fatal(1, "tb_gmb_issue: case %0d busy before the start", case_index);
          end
          run_cycle++;
          if (run_cycle > RUN_CYCLE_LIMIT)
            $fatal(1, "tb_gmb_issue: case %0d timed out", case_index);
        end
      end
      idle_clk(2);
      case_index++;
    end

    $fclose(trace_file);
    $display("tb_gmb_issue: %0d cases run", case_index);
    $finish;
  end

endmodule
