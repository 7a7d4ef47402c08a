module gmb_cread_order_fv
  import gmb_pkg::*;
  import gmb_chk_pkg::*;
  import gmb_fv_pkg::*;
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

  // geometry 3 is the 6 x 2 macro with one port
  localparam gmb_macro_cfg_t CFG = make_cfg(GEOMETRY == 3 ? 1 : GEOMETRY, GEOMETRY == 3 ? 1 : 2);
  localparam int unsigned COL_BITS = int'(CFG.col_mux_log2);
  localparam int unsigned COL_MUX = 1 << COL_BITS;
  localparam int unsigned ROWS = int'(CFG.depth) >> COL_BITS;
  localparam int unsigned PORTS = int'(CFG.ports);
  localparam logic [ROW_W-1:0] ROW_MAX = ROW_W'(ROWS - 1);
  localparam logic [COL_W-1:0] COL_MAX = COL_W'(COL_MUX - 1);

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

  gmb_reset_fv u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init ()
  );

  // run control as the wrapper gives it: a clear outside run cycles, then one start
  logic armed_q;

  always_comb begin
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
    {next_row, next_col} =
        order_step(CFG, op.row, op.col, settings_q.col_fast, down, first, last_row);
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
        assert (op.addr == scramble_addr(CFG, op.row, op.col));
      end
      if (cread) assert (op.valid && op.write);
      if (op.valid && op.write) begin
        assert (cread == (PORTS == 2 && elem_cread.enable && !at_end));
      end
      if (op.valid && cread) begin
        assert (cread_invert == elem_cread.invert);
        assert (cread_row == next_row && cread_col == next_col);
        assert (cread_addr == scramble_addr(CFG, next_row, next_col));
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
