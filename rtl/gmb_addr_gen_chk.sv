module gmb_addr_gen_chk
  import gmb_pkg::*;
  import gmb_chk_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic run_en,
    input logic issue_addr_setup,
    input logic [ROW_W-1:0] issue_addr_row_first,
    input logic [ROW_W-1:0] issue_addr_row_last,
    input logic issue_addr_col_fast,
    input logic seq_addr_load,
    input logic seq_addr_load_down,
    input logic seq_addr_step,
    input logic addr_seq_range_empty_next,
    input logic addr_seq_elem_end,
    input logic [ROW_W-1:0] addr_issue_row,
    input logic [COL_W-1:0] addr_issue_col,
    input logic [ADDR_W-1:0] addr_issue_addr,
    input logic [ROW_W-1:0] addr_issue_next_row,
    input logic [COL_W-1:0] addr_issue_next_col,
    input logic [ADDR_W-1:0] addr_issue_next_addr
);

  localparam int unsigned COL_BITS = int'(CFG.col_mux_log2);
  localparam int unsigned COL_MUX = 1 << COL_BITS;
  localparam int unsigned ROWS = int'(CFG.depth) >> COL_BITS;
  localparam logic [ROW_W-1:0] ROW_MAX = ROW_W'(ROWS > 0 ? ROWS - 1 : 0);
  localparam logic [COL_W-1:0] COL_MAX = COL_W'(COL_MUX - 1);
  localparam int unsigned COUNT_W = ROW_W + COL_W + 1;
  localparam bit TWO_PORT = cfg_two_port(CFG);

  // range of the lane
  logic [ROW_W-1:0] first_q;
  logic [ROW_W-1:0] last_q;
  logic col_fast_q;
  logic [COUNT_W-1:0] total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      last_q <= '0;
      col_fast_q <= 1'b0;
      total_q <= '0;
    end else if (run_en && issue_addr_setup) begin
      first_q <= issue_addr_row_first;
      last_q <= issue_addr_row_last > ROW_MAX ? ROW_MAX : issue_addr_row_last;
      col_fast_q <= issue_addr_col_fast;
      total_q <= ((COUNT_W'(issue_addr_row_last > ROW_MAX ? ROW_MAX : issue_addr_row_last)
          - COUNT_W'(issue_addr_row_first)) + 1'b1) << COL_BITS;
    end
  end

  // element and the position before the current one
  logic in_elem_q;
  logic down_q;
  logic fresh_q;
  logic loaded_q;
  logic [ROW_W-1:0] prev_row_q;
  logic [COL_W-1:0] prev_col_q;
  logic [COUNT_W-1:0] visits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_elem_q <= 1'b0;
      down_q <= 1'b0;
      fresh_q <= 1'b0;
      loaded_q <= 1'b0;
      prev_row_q <= '0;
      prev_col_q <= '0;
      visits_q <= '0;
    end else if (run_en) begin
      if (issue_addr_setup) begin
        in_elem_q <= 1'b0;
      end else if (seq_addr_load) begin
        in_elem_q <= 1'b1;
        down_q <= seq_addr_load_down;
      end
      fresh_q <= seq_addr_load || seq_addr_step;
      loaded_q <= seq_addr_load;
      prev_row_q <= addr_issue_row;
      prev_col_q <= addr_issue_col;
      if (seq_addr_load) begin
        visits_q <= COUNT_W'(1);
      end else if (seq_addr_step) begin
        visits_q <= visits_q + 1'b1;
      end
    end
  end

  logic [ROW_W-1:0] start_row;
  logic [COL_W-1:0] start_col;
  logic [ROW_W-1:0] end_row;
  logic [COL_W-1:0] end_col;
  logic [ROW_W-1:0] next_row;
  logic [COL_W-1:0] next_col;

  assign start_row = down_q ? last_q : first_q;
  assign start_col = down_q ? COL_MAX : '0;
  assign end_row   = down_q ? first_q : last_q;
  assign end_col   = down_q ? '0 : COL_MAX;

  always_comb begin
    {next_row, next_col} =
        order_step(CFG, prev_row_q, prev_col_q, col_fast_q, down_q, first_q, last_q);
  end

  // position after the current one, for the two-port look-ahead
  logic [ROW_W-1:0] ahead_row;
  logic [COL_W-1:0] ahead_col;

  always_comb begin
    {ahead_row, ahead_col} =
        order_step(CFG, addr_issue_row, addr_issue_col, col_fast_q, down_q, first_q, last_q);
  end

  if (TWO_PORT) begin : g_ahead
    // next position given at a step
    logic [ ROW_W-1:0] given_row_q;
    logic [ COL_W-1:0] given_col_q;
    logic [ADDR_W-1:0] given_addr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        given_row_q  <= '0;
        given_col_q  <= '0;
        given_addr_q <= '0;
      end else if (run_en && seq_addr_step) begin
        given_row_q  <= addr_issue_next_row;
        given_col_q  <= addr_issue_next_col;
        given_addr_q <= addr_issue_next_addr;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        in_elem_q && !addr_seq_elem_end |-> addr_issue_next_row == ahead_row &&
        addr_issue_next_col == ahead_col &&
        addr_issue_next_addr == scramble_addr(
        CFG, ahead_row, ahead_col
    ))
    else
      $error(
          "next position not the one after %0d,%0d in the order", addr_issue_row, addr_issue_col
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        in_elem_q && !addr_seq_elem_end |-> addr_issue_next_addr != addr_issue_addr)
    else $error("next address equals the current address %0d", addr_issue_addr);

    assert property (@(posedge clk) disable iff (!rst_n)
        in_elem_q && fresh_q && !loaded_q |-> addr_issue_row == given_row_q &&
        addr_issue_col == given_col_q && addr_issue_addr == given_addr_q)
    else $error("step did not reach the next position given before it");
  end else begin : g_no_ahead
    assert property (@(posedge clk) disable iff (!rst_n)
        addr_issue_next_row == '0 && addr_issue_next_col == '0 && addr_issue_next_addr == '0)
    else $error("next position driven on a single-port macro");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      issue_addr_setup |-> addr_seq_range_empty_next == (issue_addr_row_first > issue_addr_row_last
      || issue_addr_row_first > ROW_MAX))
  else $error("address range reported empty wrongly");

  assert property (@(posedge clk) disable iff (!rst_n) seq_addr_step |-> !addr_seq_elem_end)
  else $error("address step past the end of the element");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_elem_q |-> addr_issue_addr == scramble_addr(
      CFG, addr_issue_row, addr_issue_col
  ))
  else $error("address not the scramble of its physical position");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_elem_q |-> addr_issue_row >= first_q && addr_issue_row <= last_q &&
      addr_issue_col <= COL_MAX)
  else $error("address outside the range of the run");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_elem_q && fresh_q && loaded_q |-> addr_issue_row == start_row &&
      addr_issue_col == start_col)
  else $error("element does not start on its first address");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_elem_q && fresh_q && !loaded_q |-> addr_issue_row == next_row &&
      addr_issue_col == next_col)
  else $error("address out of physical order");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_elem_q |-> addr_seq_elem_end == (addr_issue_row == end_row && addr_issue_col == end_col))
  else $error("element end not on its last address");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_elem_q && addr_seq_elem_end |-> visits_q == total_q)
  else $error("element did not visit every address of its range once");

endmodule

bind gmb_addr_gen gmb_addr_gen_chk #(
    .CFG(CFG)
) u_addr_gen_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run_en(run_en),
    .issue_addr_setup(issue_addr_setup),
    .issue_addr_row_first(issue_addr_row_first),
    .issue_addr_row_last(issue_addr_row_last),
    .issue_addr_col_fast(issue_addr_col_fast),
    .seq_addr_load(seq_addr_load),
    .seq_addr_load_down(seq_addr_load_down),
    .seq_addr_step(seq_addr_step),
    .addr_seq_range_empty_next(addr_seq_range_empty_next),
    .addr_seq_elem_end(addr_seq_elem_end),
    .addr_issue_row(addr_issue_row),
    .addr_issue_col(addr_issue_col),
    .addr_issue_addr(addr_issue_addr),
    .addr_issue_next_row(addr_issue_next_row),
    .addr_issue_next_col(addr_issue_next_col),
    .addr_issue_next_addr(addr_issue_next_addr)
);
