module gmb_addr_order_fv
  import gmb_pkg::*;
  import gmb_chk_pkg::*;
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

  // 6 rows x mux 2 and 12 rows x mux 4, both scrambled and neither a power of two
  localparam int unsigned COL_BITS = GEOMETRY == 0 ? 1 : 2;
  localparam int unsigned COL_MUX = 1 << COL_BITS;
  localparam int unsigned ROWS = GEOMETRY == 0 ? 6 : 12;
  localparam int unsigned DEPTH = ROWS * COL_MUX;
  localparam int unsigned SCRAMBLE_ROW_BITS = GEOMETRY == 0 ? 1 : 2;

  function automatic gmb_macro_cfg_t make_cfg();
    gmb_macro_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(DEPTH);
    cfg.width = WIDTH_W'(8);
    cfg.col_mux_log2 = COL_MUX_LOG2_W'(COL_BITS);
    cfg.read_latency = RL_W'(1);
    cfg.scramble.row_bits = SCR_ROW_BITS_W'(SCRAMBLE_ROW_BITS);
    if (GEOMETRY == 0) begin
      cfg.scramble.row_sel[0] = 3'd0;
      cfg.scramble.row_inv[0] = 1'b1;
      cfg.scramble.col_sel[0] = 2'd0;
      cfg.scramble.col_inv[0] = 1'b1;
    end else begin
      cfg.scramble.row_sel[0] = 3'd1;
      cfg.scramble.row_sel[1] = 3'd0;
      cfg.scramble.row_inv[0] = 1'b1;
      cfg.scramble.col_sel[0] = 2'd1;
      cfg.scramble.col_sel[1] = 2'd0;
      cfg.scramble.col_inv[1] = 1'b1;
    end
    return cfg;
  endfunction

  localparam gmb_macro_cfg_t CFG = make_cfg();
  localparam logic [ROW_W-1:0] ROW_MAX = ROW_W'(ROWS - 1);
  localparam logic [COL_W-1:0] COL_MAX = COL_W'(COL_MUX - 1);

  // physical row of a logical address, the inverse of the scramble rule
  function automatic logic [ROW_W-1:0] physical_row(logic [ADDR_W-1:0] addr);
    logic [ROW_W-1:0] row_in;
    logic [ROW_W-1:0] row;
    row_in = ROW_W'(addr >> COL_BITS);
    row = row_in;
    for (int unsigned j = 0; j < SCRAMBLE_ROW_BITS; j++) begin
      row[CFG.scramble.row_sel[j]] = row_in[j] ^ CFG.scramble.row_inv[j];
    end
    return row;
  endfunction

  // physical column select of a logical address
  function automatic logic [COL_W-1:0] physical_col(logic [ADDR_W-1:0] addr);
    logic [COL_W-1:0] col;
    col = '0;
    for (int unsigned j = 0; j < COL_BITS; j++) begin
      col[CFG.scramble.col_sel[j]] = addr[j] ^ CFG.scramble.col_inv[j];
    end
    return col;
  endfunction

  logic load_step;
  logic step;
  logic range_empty_next;
  logic elem_end;
  logic [ROW_W-1:0] row;
  logic [COL_W-1:0] col;
  logic [ADDR_W-1:0] addr;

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
      .addr_issue_addr(addr)
  );

  // A free constant: a flop that holds its value, with neither reset nor initial value.
  logic [ADDR_W-1:0] watch_addr;

  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
  end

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
    // the range check reaches the sequencer in the start cycle
    if (rst_n && setup) assert (range_empty_next == (row_first > row_last || row_first > ROW_MAX));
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

  // reference order
  logic fresh_q;
  logic loaded_q;
  logic [ROW_W-1:0] prev_row_q;
  logic [COL_W-1:0] prev_col_q;
  logic [ROW_W-1:0] next_row;
  logic [COL_W-1:0] next_col;
  logic [ROW_W-1:0] start_row;
  logic [COL_W-1:0] start_col;
  logic [ROW_W-1:0] end_row;
  logic [COL_W-1:0] end_col;
  logic [ROW_W-1:0] watch_row;
  logic watch_in_range;
  logic watch_hit;
  logic [1:0] watch_count_q;
  logic [1:0] watch_count;

  assign start_row = down_q ? last_q : first_q;
  assign start_col = down_q ? COL_MAX : '0;
  assign end_row   = down_q ? first_q : last_q;
  assign end_col   = down_q ? '0 : COL_MAX;

  always_comb begin
    {next_row, next_col} =
        order_step(CFG, prev_row_q, prev_col_q, col_fast_q, down_q, first_q, last_q);
  end

  assign watch_row = physical_row(watch_addr);
  assign watch_in_range = watch_row >= first_q && watch_row <= last_q;
  assign watch_hit = fresh_q && addr == watch_addr;
  assign watch_count = (loaded_q ? 2'd0 : watch_count_q) + 2'(watch_hit);

  // a position is issued in the run cycles after the load or step that brought it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
      loaded_q <= 1'b0;
      prev_row_q <= '0;
      prev_col_q <= '0;
      watch_count_q <= '0;
    end else if (run_en) begin
      fresh_q  <= load || step;
      loaded_q <= load;
      if (fresh_q) begin
        prev_row_q <= row;
        prev_col_q <= col;
      end
      watch_count_q <= watch_count == 2'd3 ? 2'd2 : watch_count;
    end
  end

  // properties
  always_comb begin
    if (rst_n && in_elem_q) begin
      assert (addr == scramble_addr(CFG, row, col));
      if (fresh_q && loaded_q) assert (row == start_row && col == start_col);
      if (fresh_q && !loaded_q) assert (row == next_row && col == next_col);
      assert (row >= first_q && row <= last_q && col <= COL_MAX);
      // the element ends exactly on its last address, having visited every address once
      assert (elem_end == (row == end_row && col == end_col));
      assert (watch_count <= 2'(watch_in_range));
      if (elem_end) assert (watch_count == 2'(watch_in_range));
    end
  end

  // Induction helpers. They read the address generator's own registers and place the
  // tracked address before or after the current one in the order of the element.
  logic [COL_W-1:0] watch_col;
  logic watch_passed;

  assign watch_col = physical_col(watch_addr);

  always_comb begin
    if (col_fast_q) begin
      watch_passed = watch_row < row || (watch_row == row && watch_col <= col);
      if (down_q) watch_passed = watch_row > row || (watch_row == row && watch_col >= col);
    end else begin
      watch_passed = watch_col < col || (watch_col == col && watch_row <= row);
      if (down_q) watch_passed = watch_col > col || (watch_col == col && watch_row >= row);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (empty_q == (!ready_q || first_q > last_q) && last_q <= ROW_MAX);
    end
    if (rst_n && ready_q) begin
      assert (u_addr_gen.range_first_q == first_q && u_addr_gen.range_last_q == last_q);
      assert (u_addr_gen.range_first_inc_q == first_q + 1'b1);
      assert (u_addr_gen.range_last_dec_q == last_q - 1'b1);
      assert (u_addr_gen.range_single_q == (first_q == last_q));
      assert (u_addr_gen.col_fast_q == col_fast_q);
    end
    if (rst_n && in_elem_q) begin
      assert (!empty_q && ready_q);
      assert (u_addr_gen.down_q == down_q);
      assert (u_addr_gen.row_before_stop_q == (down_q ? first_q + 1'b1 : last_q - 1'b1));
      assert (u_addr_gen.row_at_stop_q == (row == (down_q ? first_q : last_q)));
      assert (u_addr_gen.col_at_stop_q == (col == (down_q ? '0 : COL_MAX)));
      assert (fresh_q || !loaded_q);
      if (!fresh_q) assert (prev_row_q == row && prev_col_q == col);
      assert (watch_count == 2'(watch_in_range && watch_passed));
    end
  end

  // reachable states
  logic leave;
  assign leave = rst_n && run_en && done;

  always_comb begin
    cover (leave && !down_q && !col_fast_q && first_q != '0 && last_q != ROW_MAX &&
           last_q > first_q + 2'd2);
    cover (leave && down_q && !col_fast_q && first_q != '0 && last_q != ROW_MAX &&
           last_q > first_q + 2'd2);
    cover (leave && !down_q && col_fast_q && first_q != '0 && last_q != ROW_MAX &&
           last_q > first_q + 2'd2);
    cover (leave && down_q && col_fast_q && first_q != '0 && last_q != ROW_MAX &&
           last_q > first_q + 2'd2);
    cover (leave && load && load_down != down_q);
    cover (leave && watch_count == 2'd1 && watch_addr != addr && last_q > first_q + 2'd2);
  end

endmodule
