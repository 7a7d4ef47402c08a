module gmb_issue_chk
  import gmb_pkg::*;
  import gmb_chk_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    input logic rst_n,
    input logic run_en,
    input logic run_clear,
    input logic lane_start,
    input logic lane_abort,
    input gmb_prog_t prog,
    input gmb_settings_t settings,
    input gmb_issue_t issue_lane_op,
    input logic issue_lane_busy,
    input logic issue_lane_last
);

  localparam int unsigned COL_BITS = int'(CFG.col_mux_log2);
  localparam int unsigned COL_MUX = 1 << COL_BITS;
  localparam int unsigned ROWS = int'(CFG.depth) >> COL_BITS;
  localparam logic [ROW_W-1:0] ROW_MAX = ROW_W'(ROWS > 0 ? ROWS - 1 : 0);
  localparam logic [COL_W-1:0] COL_MAX = COL_W'(COL_MUX - 1);
  localparam int unsigned WIDTH = int'(CFG.width);
  localparam bit TWO_PORT = cfg_two_port(CFG);

  // scramble table must be a bijection
  function automatic bit scramble_ok();
    logic [SCR_ROW_BITS_MAX-1:0] row_seen;
    logic [COL_W-1:0] col_seen;
    int unsigned row_bits;
    row_bits = int'(CFG.scramble.row_bits);
    if (row_bits > SCR_ROW_BITS_MAX || ROWS % (1 << row_bits) != 0) return 1'b0;
    row_seen = '0;
    for (int unsigned bit_index = 0; bit_index < row_bits; bit_index++) begin
      if (int'(CFG.scramble.row_sel[bit_index]) >= row_bits) return 1'b0;
      if (row_seen[CFG.scramble.row_sel[bit_index]]) return 1'b0;
      row_seen[CFG.scramble.row_sel[bit_index]] = 1'b1;
    end
    col_seen = '0;
    for (int unsigned bit_index = 0; bit_index + 1 <= COL_BITS; bit_index++) begin
      if (int'(CFG.scramble.col_sel[bit_index]) + 1 > COL_BITS) return 1'b0;
      if (col_seen[CFG.scramble.col_sel[bit_index]]) return 1'b0;
      col_seen[CFG.scramble.col_sel[bit_index]] = 1'b1;
    end
    return 1'b1;
  endfunction

  if (CFG.depth != '0 && !scramble_ok()) begin : g_bad_scramble
    $error("gmb_issue_chk: the scramble entry is not a bijection on %0d rows", ROWS);
  end

  logic lane_clear;
  logic [$bits(gmb_issue_t)+1:0] lane_outputs;

  assign lane_clear   = run_clear || lane_abort;
  assign lane_outputs = {issue_lane_op, issue_lane_busy, issue_lane_last};

  // lane phase and the run cycle before
  logic prepare_q;
  logic prev_busy_q;
  logic prev_last_q;
  logic prev_valid_q;
  logic [ELEM_IDX_W-1:0] prev_elem_q;
  logic [OP_IDX_W-1:0] prev_op_q;
  logic [ROW_W-1:0] prev_row_q;
  logic [COL_W-1:0] prev_col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepare_q <= 1'b0;
      prev_busy_q <= 1'b0;
      prev_last_q <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_elem_q <= '0;
      prev_op_q <= '0;
      prev_row_q <= '0;
      prev_col_q <= '0;
    end else if (lane_clear) begin
      prepare_q <= 1'b0;
      prev_busy_q <= 1'b0;
      prev_last_q <= 1'b0;
      prev_valid_q <= 1'b0;
    end else if (run_en) begin
      prepare_q <= lane_start;
      prev_busy_q <= issue_lane_busy && !lane_start;
      prev_last_q <= issue_lane_last;
      prev_valid_q <= issue_lane_op.valid;
      prev_elem_q <= issue_lane_op.elem;
      prev_op_q <= issue_lane_op.op;
      prev_row_q <= issue_lane_op.row;
      prev_col_q <= issue_lane_op.col;
    end
  end

  // range of the lane
  logic [ROW_W-1:0] first_q;
  logic [ROW_W-1:0] last_q;
  logic empty_q;
  logic [ROW_W+COL_W:0] total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      last_q  <= '0;
      empty_q <= 1'b1;
      total_q <= '0;
    end else if (run_en && lane_start) begin
      first_q <= settings.row_first;
      last_q <= settings.row_last > ROW_MAX ? ROW_MAX : settings.row_last;
      empty_q <= settings.row_first > settings.row_last || settings.row_first > ROW_MAX;
      total_q <= ((ROW_W + COL_W + 1)'(settings.row_last > ROW_MAX ? ROW_MAX : settings.row_last)
          - (ROW_W + COL_W + 1)'(settings.row_first) + 1'b1) << COL_BITS;
    end
  end

  // expected element and position
  gmb_dir_e elem_dir;
  logic [OP_CNT_W-1:0] elem_op_count;
  logic [ELEM_ARG_W-1:0] elem_arg;
  logic elem_down;
  logic [OP_IDX_W-1:0] op_last;
  logic [1:0] op_code;
  logic at_start;
  logic at_end;
  logic [ROW_W-1:0] next_row;
  logic [COL_W-1:0] next_col;
  logic nothing;
  logic [WALK_W-1:0] passes;

  assign elem_dir = prog.elems[issue_lane_op.elem].dir;
  assign elem_op_count = prog.elems[issue_lane_op.elem].op_count;
  assign elem_arg = prog.elems[issue_lane_op.elem].arg;
  assign elem_down = elem_dir == DIR_DOWN || (elem_dir == DIR_EITHER && settings.either_down);
  assign op_last = elem_op_count - OP_IDX_W'(1);
  assign op_code = elem_arg[2*issue_lane_op.op+:2];
  assign at_start = elem_down ? issue_lane_op.row == last_q && issue_lane_op.col == COL_MAX
                              : issue_lane_op.row == first_q && issue_lane_op.col == '0;
  assign at_end = elem_down ? issue_lane_op.row == first_q && issue_lane_op.col == '0
                            : issue_lane_op.row == last_q && issue_lane_op.col == COL_MAX;

  always_comb begin
    {next_row, next_col} =
        order_step(CFG, prev_row_q, prev_col_q, settings.col_fast, elem_down, first_q, last_q);
  end

  // position after the issued one in the element's order, and the concurrent-read field
  logic [ROW_W-1:0] order_row;
  logic [COL_W-1:0] order_col;
  logic [1:0] cread_code;

  assign cread_code = elem_arg[CREAD_LSB+2*issue_lane_op.op+:2];

  always_comb begin
    {order_row, order_col} = order_step(CFG, issue_lane_op.row, issue_lane_op.col,
                                        settings.col_fast, elem_down, first_q, last_q);
  end

  always_comb begin
    nothing = 1'b1;
    for (int unsigned elem = 0; elem < PROG_ELEMS; elem++) begin
      if (elem < int'(prog.elem_count) && (prog.elems[elem].dir == DIR_PAUSE || !empty_q)) begin
        nothing = 1'b0;
      end
    end
  end

  assign passes = settings.walk_passes == '0 || int'(settings.walk_passes) > WIDTH
      ? WALK_W'(WIDTH) : settings.walk_passes;

  // addresses visited in the current element
  logic [ROW_W+COL_W:0] count_q;
  logic [ROW_W+COL_W:0] count_now;
  logic elem_end;

  assign count_now = issue_lane_op.op == '0 ? count_q + 1'b1 : count_q;
  assign elem_end  = issue_lane_op.valid && issue_lane_op.op == op_last && at_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (lane_clear || (run_en && lane_start)) begin
      count_q <= '0;
    end else if (run_en && issue_lane_op.valid) begin
      count_q <= elem_end ? '0 : count_now;
    end
  end

  // rst_n also disables the assertions, which Verilator reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || lane_clear);
  /* verilator lint_on SYNCASYNCNET */

  // outputs hold between run cycles; a clear empties the stage over two clk cycles
  logic lane_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_clear_q <= 1'b0;
    end else begin
      lane_clear_q <= lane_clear;
    end
  end

  a_hold :
  assert property (disable iff (!rst_n || lane_clear || lane_clear_q) !run_en |=> $stable(
      lane_outputs
  ));

  // start and end of a lane
  a_prepare_busy :
  assert property (run_en && prepare_q |-> issue_lane_busy && !issue_lane_op.valid);
  a_prepare_nothing :
  assert property (run_en && prepare_q |-> issue_lane_last == nothing);
  a_no_gap :
  assert property (run_en && prev_busy_q && !prev_last_q |-> issue_lane_busy);
  a_end :
  assert property (run_en && prev_last_q && !prepare_q |-> !issue_lane_busy);
  a_last_busy :
  assert property (issue_lane_last |-> issue_lane_busy);
  a_valid_busy :
  assert property (issue_lane_op.valid |-> issue_lane_busy);

  // exactly one operation or pause cycle per run cycle
  a_pause_cycle :
  assert property (run_en && issue_lane_busy && !prepare_q && !issue_lane_op.valid
      |-> elem_dir == DIR_PAUSE && ELEM_CNT_W'(issue_lane_op.elem) < prog.elem_count);
  a_op_fields :
  assert property (run_en && issue_lane_op.valid |-> elem_dir != DIR_PAUSE
      && ELEM_CNT_W'(issue_lane_op.elem) < prog.elem_count
      && issue_lane_op.op <= op_last
      && {issue_lane_op.write, issue_lane_op.invert} == op_code
      && issue_lane_op.bg == settings.bg
      && (issue_lane_op.bg inside {BG_WALK1, BG_WALK0} ? issue_lane_op.walk < passes
                                                        : issue_lane_op.walk == '0));
  a_op_position :
  assert property (run_en && issue_lane_op.valid |-> !empty_q
      && issue_lane_op.row >= first_q && issue_lane_op.row <= last_q
      && int'(issue_lane_op.col) < COL_MUX
      && int'(issue_lane_op.addr) < int'(CFG.depth));
  a_op_addr :
  assert property (run_en && issue_lane_op.valid |-> issue_lane_op.addr == scramble_addr(
      CFG, issue_lane_op.row, issue_lane_op.col
  ));

  // operations of one address follow each other
  a_op_sequence :
  assert property (run_en && issue_lane_op.valid && issue_lane_op.op != '0 |-> prev_valid_q
      && prev_op_q + 1'b1 == issue_lane_op.op && prev_elem_q == issue_lane_op.elem
      && prev_row_q == issue_lane_op.row && prev_col_q == issue_lane_op.col);

  // every address of an element once, in order
  a_elem_first :
  assert property (run_en && issue_lane_op.valid && issue_lane_op.op == '0 && count_q == '0
      |-> at_start);
  a_addr_step :
  assert property (run_en && issue_lane_op.valid && issue_lane_op.op == '0 && count_q != '0
      |-> prev_valid_q && prev_op_q == op_last && prev_elem_q == issue_lane_op.elem
      && issue_lane_op.row == next_row && issue_lane_op.col == next_col);
  // a concurrent read goes with a write that enables it, to the next position of the order
  a_cread_valid :
  assert property (issue_lane_op.cread |-> issue_lane_op.valid && issue_lane_op.write);
  a_cread_when :
  assert property (run_en && issue_lane_op.valid |-> issue_lane_op.cread
      == (TWO_PORT && issue_lane_op.write && cread_code[1] && !at_end));
  a_cread_position :
  assert property (run_en && issue_lane_op.cread |-> issue_lane_op.next_row == order_row
      && issue_lane_op.next_col == order_col
      && issue_lane_op.next_addr == scramble_addr(
      CFG, order_row, order_col
  ) && issue_lane_op.cread_invert == cread_code[0]);
  a_cread_other_addr :
  assert property (issue_lane_op.cread |-> issue_lane_op.next_addr != issue_lane_op.addr);
  a_cread_single_port :
  assert property (!TWO_PORT |-> !issue_lane_op.cread);

  // the element's next position is the one its last concurrent read gave
  logic cread_pending_q;
  logic [ROW_W-1:0] cread_row_q;
  logic [COL_W-1:0] cread_col_q;
  logic [ROW_W-1:0] cread_from_row_q;
  logic [COL_W-1:0] cread_from_col_q;
  logic [ELEM_IDX_W-1:0] cread_elem_q;
  logic [WALK_W-1:0] cread_walk_q;
  logic moved;

  assign moved = issue_lane_op.valid &&
      (issue_lane_op.row != cread_from_row_q || issue_lane_op.col != cread_from_col_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cread_pending_q <= 1'b0;
      cread_row_q <= '0;
      cread_col_q <= '0;
      cread_from_row_q <= '0;
      cread_from_col_q <= '0;
      cread_elem_q <= '0;
      cread_walk_q <= '0;
    end else if (lane_clear || (run_en && lane_start)) begin
      cread_pending_q <= 1'b0;
    end else if (run_en && issue_lane_op.cread) begin
      cread_pending_q <= 1'b1;
      cread_row_q <= issue_lane_op.next_row;
      cread_col_q <= issue_lane_op.next_col;
      cread_from_row_q <= issue_lane_op.row;
      cread_from_col_q <= issue_lane_op.col;
      cread_elem_q <= issue_lane_op.elem;
      cread_walk_q <= issue_lane_op.walk;
    end else if (run_en && cread_pending_q && moved) begin
      cread_pending_q <= 1'b0;
    end
  end

  a_cread_next_visit :
  assert property (run_en && cread_pending_q && moved |-> issue_lane_op.row == cread_row_q
      && issue_lane_op.col == cread_col_q && issue_lane_op.elem == cread_elem_q
      && issue_lane_op.walk == cread_walk_q);
  a_cread_pending_busy :
  assert property (cread_pending_q |-> issue_lane_busy);

  a_addr_count :
  assert property (run_en && issue_lane_op.valid |-> count_now <= total_q);
  a_elem_count :
  assert property (run_en && elem_end |-> count_now == total_q);

endmodule

bind gmb_issue gmb_issue_chk #(
    .CFG(CFG)
) u_issue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run_en(run_en),
    .run_clear(run_clear),
    .lane_start(lane_start),
    .lane_abort(lane_abort),
    .prog(prog),
    .settings(settings),
    .issue_lane_op(issue_lane_op),
    .issue_lane_busy(issue_lane_busy),
    .issue_lane_last(issue_lane_last)
);
