module gmb_cread_order_fv
  import gmb_pkg::*;
#(
    parameter int unsigned GEOMETRY = 0
) (
    input logic clk,
    input logic rst_n,
    input logic run_en,
    input logic run_clear,
    input logic lane_start,
    input logic lane_abort,
    input gmb_prog_t prog_in,
    input gmb_settings_t settings_in
);

  // 4 rows x mux 1, 6 rows x mux 2 and 3 rows x mux 4, two-port; geometry 3 is the 6 x 2
  // macro with one port
  localparam int unsigned COL_BITS = GEOMETRY == 0 ? 0 : GEOMETRY == 2 ? 2 : 1;
  localparam int unsigned COL_MUX = 1 << COL_BITS;
  localparam int unsigned ROWS = GEOMETRY == 0 ? 4 : GEOMETRY == 2 ? 3 : 6;
  localparam int unsigned DEPTH = ROWS * COL_MUX;
  localparam int unsigned SCRAMBLE_ROW_BITS = GEOMETRY == 2 ? 0 : 1;
  localparam int unsigned PORTS = GEOMETRY == 3 ? 1 : 2;

  function automatic gmb_macro_cfg_t make_cfg();
    gmb_macro_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(DEPTH);
    cfg.width = WIDTH_W'(8);
    cfg.col_mux_log2 = COL_MUX_LOG2_W'(COL_BITS);
    cfg.read_latency = RL_W'(1);
    cfg.ports = PORTS_W'(PORTS);
    cfg.weight = WEIGHT_W'(1);
    cfg.weight_concurrent = WEIGHT_W'(PORTS);
    cfg.scramble.row_bits = SCR_ROW_BITS_W'(SCRAMBLE_ROW_BITS);
    if (GEOMETRY == 2) begin
      cfg.scramble.col_sel[0] = 2'd1;
      cfg.scramble.col_sel[1] = 2'd0;
      cfg.scramble.col_inv[0] = 1'b1;
    end else begin
      cfg.scramble.row_sel[0] = 3'd0;
      cfg.scramble.row_inv[0] = 1'b1;
      if (COL_BITS != 0) begin
        cfg.scramble.col_sel[0] = 2'd0;
        cfg.scramble.col_inv[0] = 1'b1;
      end
    end
    return cfg;
  endfunction

  localparam gmb_macro_cfg_t CFG = make_cfg();
  localparam logic [ROW_W-1:0] ROW_MAX = ROW_W'(ROWS - 1);
  localparam logic [COL_W-1:0] COL_MAX = COL_W'(COL_MUX - 1);

  // logical address of a physical position, written from the scramble rule
  function automatic logic [ADDR_W-1:0] logical_addr(logic [ROW_W-1:0] row, logic [COL_W-1:0] col);
    logic [ROW_W-1:0] row_out;
    logic [COL_W-1:0] col_out;
    row_out = row;
    for (int unsigned j = 0; j < SCRAMBLE_ROW_BITS; j++) begin
      row_out[j] = row[CFG.scramble.row_sel[j]] ^ CFG.scramble.row_inv[j];
    end
    col_out = '0;
    for (int unsigned j = 0; j < COL_BITS; j++) begin
      col_out[j] = col[CFG.scramble.col_sel[j]] ^ CFG.scramble.col_inv[j];
    end
    return ADDR_W'(row_out) * ADDR_W'(COL_MUX) + ADDR_W'(col_out);
  endfunction

  // program and settings, taken at the clear of each run and held through it
  gmb_prog_t prog_q;
  gmb_settings_t settings_q;

  always_ff @(posedge clk) begin
    if (run_clear) begin
      prog_q <= prog_in;
      settings_q <= settings_in;
    end
  end

  gmb_issue_t op;
  logic busy;
  logic last;

  gmb_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .run_en(run_en),
      .run_clear(run_clear),
      .lane_start(lane_start),
      .lane_abort(lane_abort),
      .prog(prog_q),
      .settings(settings_q),
      .issue_lane_op(op),
      .issue_lane_busy(busy),
      .issue_lane_last(last)
  );

  // concurrent read that leaves with the operation
  logic cread;
  logic cread_invert;
  logic [ROW_W-1:0] cread_row;
  logic [COL_W-1:0] cread_col;
  logic [ADDR_W-1:0] cread_addr;

  assign cread = op.cread;
  assign cread_invert = op.cread_invert;
  assign cread_row = op.next_row;
  assign cread_col = op.next_col;
  assign cread_addr = op.next_addr;

  // run control as the wrapper gives it: a clear outside run cycles, then one start
  logic init_q = 1'b1;
  logic armed_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
    if (run_clear) assume (!run_en);
    if (lane_start) assume (run_en && armed_q && !lane_abort);
    if (lane_abort) assume (run_en);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (run_clear) begin
      armed_q <= 1'b1;
    end else if (run_en && (lane_start || lane_abort)) begin
      armed_q <= 1'b0;
    end
  end

  // reference order of the operation's element
  gmb_elem_t elem;
  gmb_cread_t elem_cread;
  logic down;
  logic [ROW_W-1:0] first;
  logic [ROW_W-1:0] last_row;
  logic at_end;
  logic single;
  logic [ROW_W-1:0] next_row;
  logic [COL_W-1:0] next_col;

  assign elem = prog_q.elems[op.elem];
  assign elem_cread = gmb_cread_t'(2'(elem.arg >> (CREAD_LSB + 2 * op.op)));
  assign down = elem.dir == DIR_DOWN || (elem.dir == DIR_EITHER && settings_q.either_down);
  assign first = settings_q.row_first;
  assign last_row = settings_q.row_last > ROW_MAX ? ROW_MAX : settings_q.row_last;
  assign at_end = down ? (op.row == first && op.col == '0) : (op.row == last_row && op.col == COL_MAX);
  assign single = first == last_row && COL_MUX == 1;

  always_comb begin
    next_row = op.row;
    next_col = op.col;
    if (settings_q.col_fast) begin
      if (op.col == (down ? '0 : COL_MAX)) begin
        next_col = down ? COL_MAX : '0;
        next_row = down ? op.row - 1'b1 : op.row + 1'b1;
      end else begin
        next_col = down ? op.col - 1'b1 : op.col + 1'b1;
      end
    end else begin
      if (op.row == (down ? first : last_row)) begin
        next_row = down ? last_row : first;
        next_col = down ? op.col - 1'b1 : op.col + 1'b1;
      end else begin
        next_row = down ? op.row - 1'b1 : op.row + 1'b1;
      end
    end
  end

  // the position that the element visits next, seen when it issues there
  logic pending_q;
  logic [ROW_W-1:0] pending_row_q;
  logic [COL_W-1:0] pending_col_q;
  logic [ROW_W-1:0] from_row_q;
  logic [COL_W-1:0] from_col_q;
  logic [ELEM_IDX_W-1:0] pending_elem_q;
  logic [WALK_W-1:0] pending_walk_q;
  logic moved;

  assign moved = op.valid && (op.row != from_row_q || op.col != from_col_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      pending_row_q <= '0;
      pending_col_q <= '0;
      from_row_q <= '0;
      from_col_q <= '0;
      pending_elem_q <= '0;
      pending_walk_q <= '0;
    end else if (run_clear || (run_en && (lane_start || lane_abort))) begin
      pending_q <= 1'b0;
    end else if (op.valid && cread) begin
      pending_q <= 1'b1;
      pending_row_q <= cread_row;
      pending_col_q <= cread_col;
      from_row_q <= op.row;
      from_col_q <= op.col;
      pending_elem_q <= op.elem;
      pending_walk_q <= op.walk;
    end else if (pending_q && moved) begin
      pending_q <= 1'b0;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      if (op.valid) begin
        assert (op.row >= first && op.row <= last_row && op.col <= COL_MAX);
        assert (op.addr == logical_addr(op.row, op.col));
      end
      if (cread) assert (op.valid && op.write);
      if (op.valid && op.write) begin
        assert (cread == (PORTS == 2 && elem_cread.enable && !at_end));
      end
      if (op.valid && cread) begin
        assert (cread_invert == elem_cread.invert);
        assert (cread_row == next_row && cread_col == next_col);
        assert (cread_addr == logical_addr(next_row, next_col));
        assert (cread_addr != op.addr);
        assert (!single);
      end
      if (pending_q && moved) begin
        assert (op.row == pending_row_q && op.col == pending_col_q);
        assert (op.elem == pending_elem_q && op.walk == pending_walk_q);
      end
      if (pending_q) assert (busy);
    end
  end

  // reachable states
  logic issue;
  assign issue = rst_n && op.valid && op.write;

  generate
    if (PORTS == 1) begin : g_single_port_cover
      always_comb begin
        cover (issue && elem_cread.enable && !at_end);
      end
    end else if (COL_MUX == 1) begin : g_mux1_cover
      always_comb begin
        cover (issue && elem_cread.enable && single);
        cover (issue && cread && down);
        cover (issue && elem_cread.enable && at_end && !single);
        cover (rst_n && pending_q && moved);
      end
    end else begin : g_wrap_cover
      always_comb begin
        cover (issue && cread && !down && !settings_q.col_fast && next_row == first &&
               next_col != '0);
        cover (issue && cread && down && !settings_q.col_fast && next_row == last_row &&
               next_col != COL_MAX);
        cover (issue && cread && !down && settings_q.col_fast && next_col == '0);
        cover (issue && cread && down && settings_q.col_fast && next_col == COL_MAX);
        cover (rst_n && pending_q && moved && elem.op_count > 3'd1);
      end
    end
  endgenerate

endmodule
