module gmb_cread_next_fv
  import gmb_pkg::*;
  import gmb_chk_pkg::*;
  import gmb_fv_pkg::*;
#(
    parameter int unsigned GEOMETRY = 0
) (
    input logic clk,
    input logic rst_n,
    input logic run_en,
    input logic setup,
    input logic [ROW_W-1:0] row_first,
    input logic [ROW_W-1:0] row_last,
    input logic col_fast,
    input logic load,
    input logic load_down,
    input logic op_last,
    input logic finish
);

  localparam gmb_macro_cfg_t CFG = make_cfg(GEOMETRY, 2);
  localparam int unsigned COL_BITS = int'(CFG.col_mux_log2);
  localparam int unsigned COL_MUX = 1 << COL_BITS;
  localparam int unsigned ROWS = int'(CFG.depth) >> COL_BITS;
  localparam logic [ROW_W-1:0] ROW_MAX = ROW_W'(ROWS - 1);
  localparam logic [COL_W-1:0] COL_MAX = COL_W'(COL_MUX - 1);

  logic step;
  logic range_empty_next;
  logic elem_end;
  logic [ROW_W-1:0] row;
  logic [COL_W-1:0] col;
  logic [ADDR_W-1:0] addr;
  logic [ROW_W-1:0] next_row;
  logic [COL_W-1:0] next_col;
  logic [ADDR_W-1:0] next_addr;

  gmb_addr_gen #(
      .CFG(CFG)
  ) u_addr_gen (
      .clk(clk),
      .rst_n(rst_n),
      .run_en(run_en),
      .issue_addr_setup(setup),
      .issue_addr_row_first(row_first),
      .issue_addr_row_last(row_last),
      .issue_addr_col_fast(col_fast),
      .seq_addr_load(load),
      .seq_addr_load_down(load_down),
      .seq_addr_step(step),
      .addr_seq_range_empty_next(range_empty_next),
      .addr_seq_elem_end(elem_end),
      .addr_issue_row(row),
      .addr_issue_col(col),
      .addr_issue_addr(addr),
      .addr_issue_next_row(next_row),
      .addr_issue_next_col(next_col),
      .addr_issue_next_addr(next_addr)
  );

  gmb_reset_fv u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init ()
  );

  // range of the lane, taken at its start
  logic ready_q;
  logic [ROW_W-1:0] first_q;
  logic [ROW_W-1:0] last_q;
  logic empty_q;
  logic col_fast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      first_q <= '0;
      last_q <= '0;
      empty_q <= 1'b1;
      col_fast_q <= 1'b0;
    end else if (run_en && setup) begin
      ready_q <= 1'b1;
      first_q <= row_first;
      last_q <= row_last > ROW_MAX ? ROW_MAX : row_last;
      empty_q <= row_first > row_last || row_first > ROW_MAX;
      col_fast_q <= col_fast;
    end
  end

  // element state of the sequencer
  logic in_elem_q;
  logic down_q;
  logic done;

  // The sequencer steps on the last operation of an address and, on the last address,
  // ends the element instead; it loads the next element in that cycle or after a pause.
  assign step = in_elem_q && op_last && !elem_end;
  assign done = in_elem_q && op_last && elem_end;

  always_comb begin
    if (setup) assume (!in_elem_q && !load);
    if (load) assume (ready_q && !empty_q && (!in_elem_q || done));
    if (finish) assume (done && !load);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_elem_q <= 1'b0;
      down_q <= 1'b0;
    end else if (run_en) begin
      if (load) begin
        in_elem_q <= 1'b1;
        down_q <= load_down;
      end else if (done) begin
        in_elem_q <= 1'b0;
      end
    end
  end

  // next position of the order, from the specification
  logic [ROW_W-1:0] order_row;
  logic [COL_W-1:0] order_col;
  logic at_end;
  logic single;

  assign at_end = down_q ? (row == first_q && col == '0) : (row == last_q && col == COL_MAX);
  assign single = first_q == last_q && COL_MUX == 1;

  always_comb begin
    {order_row, order_col} = order_step(CFG, row, col, col_fast_q, down_q, first_q, last_q);
  end

  // the next position announced before a step, compared with the one the step reaches
  logic loaded_q;
  logic stepped_q;
  logic [ROW_W-1:0] announced_row_q;
  logic [COL_W-1:0] announced_col_q;
  logic [ADDR_W-1:0] announced_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      stepped_q <= 1'b0;
      announced_row_q <= '0;
      announced_col_q <= '0;
      announced_addr_q <= '0;
    end else if (run_en) begin
      loaded_q  <= load;
      stepped_q <= step;
      if (step) begin
        announced_row_q  <= next_row;
        announced_col_q  <= next_col;
        announced_addr_q <= next_addr;
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n && in_elem_q) begin
      assert (row >= first_q && row <= last_q && col <= COL_MAX);
      assert (elem_end == at_end);
      if (loaded_q) begin
        assert (row == (down_q ? last_q : first_q) && col == (down_q ? COL_MAX : '0));
        assert (addr == scramble_addr(CFG, row, col));
      end
      if (single) assert (elem_end);
      if (!elem_end) begin
        assert (next_row == order_row && next_col == order_col);
        assert (next_addr == scramble_addr(CFG, order_row, order_col));
        assert (next_addr != addr);
        assert (addr == scramble_addr(CFG, row, col));
      end
      if (stepped_q) begin
        assert (row == announced_row_q && col == announced_col_q && addr == announced_addr_q);
      end
    end
  end

  // reachable states
  logic moving;
  assign moving = rst_n && run_en && in_elem_q && !elem_end;

  generate
    if (COL_MUX > 1) begin : g_wrap_cover
      always_comb begin
        cover (moving && !down_q && !col_fast_q && order_row == first_q && order_col != '0 &&
               first_q != '0);
        cover (moving && down_q && !col_fast_q && order_row == last_q && order_col != COL_MAX &&
               last_q != ROW_MAX);
        cover (moving && !down_q && col_fast_q && order_col == '0 && order_row != first_q);
        cover (moving && down_q && col_fast_q && order_col == COL_MAX && order_row != last_q);
      end
    end else begin : g_single_cover
      always_comb begin
        cover (rst_n && run_en && in_elem_q && single && first_q != '0 && op_last);
        cover (moving && down_q && row != last_q && first_q != '0);
      end
    end
  endgenerate

  always_comb begin
    cover (rst_n && run_en && stepped_q && in_elem_q && elem_end && last_q > first_q + 2'd1);
  end

endmodule
