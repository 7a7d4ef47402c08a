module gmb_addr_gen
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    input logic rst_n,
    input logic run_en,

    input logic issue_addr_setup,
    input logic [ROW_W-1:0] issue_addr_row_first,
    input logic [ROW_W-1:0] issue_addr_row_last,
    input logic issue_addr_col_fast,

    input  logic seq_addr_load,
    input  logic seq_addr_load_down,
    input  logic seq_addr_step,
    output logic addr_seq_range_empty_next,
    output logic addr_seq_elem_end,

    output logic [ ROW_W-1:0] addr_issue_row,
    output logic [ COL_W-1:0] addr_issue_col,
    output logic [ADDR_W-1:0] addr_issue_addr,

    output logic [ ROW_W-1:0] addr_issue_next_row,
    output logic [ COL_W-1:0] addr_issue_next_col,
    output logic [ADDR_W-1:0] addr_issue_next_addr
);

  localparam int unsigned COL_BITS = int'(CFG.col_mux_log2);
  localparam int unsigned ROWS = int'(CFG.depth) >> COL_BITS;
  localparam logic [ROW_W-1:0] ROW_MAX = ROW_W'(ROWS > 0 ? ROWS - 1 : 0);
  localparam logic [ROW_W-1:0] ROW_MAX_DEC = ROW_W'(ROWS > 1 ? ROWS - 2 : 0);
  localparam logic [COL_W-1:0] COL_MAX = COL_W'((1 << COL_BITS) - 1);
  localparam logic [COL_W-1:0] COL_MAX_DEC = COL_W'(COL_BITS > 0 ? (1 << COL_BITS) - 2 : 0);
  localparam bit SINGLE_COL = COL_BITS == 0;
  localparam bit TWO_PORT = cfg_two_port(CFG);


  // clipped range, held for the lane
  logic [ROW_W-1:0] range_first_q;
  logic [ROW_W-1:0] range_last_q;
  logic [ROW_W-1:0] range_first_inc_q;
  logic [ROW_W-1:0] range_last_dec_q;
  logic range_single_q;
  logic col_fast_q;
  logic last_clipped;

  assign last_clipped = issue_addr_row_last > ROW_MAX;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_first_q <= '0;
      range_last_q <= '0;
      range_first_inc_q <= '0;
      range_last_dec_q <= '0;
      range_single_q <= 1'b0;
      col_fast_q <= 1'b0;
    end else if (run_en && issue_addr_setup) begin
      range_first_q <= issue_addr_row_first;
      range_last_q <= last_clipped ? ROW_MAX : issue_addr_row_last;
      range_first_inc_q <= issue_addr_row_first + ROW_W'(1);
      range_last_dec_q <= last_clipped ? ROW_MAX_DEC : issue_addr_row_last - ROW_W'(1);
      range_single_q <= last_clipped ? issue_addr_row_first == ROW_MAX
                                     : issue_addr_row_first == issue_addr_row_last;
      col_fast_q <= issue_addr_col_fast;
    end
  end

  // The empty range goes to the sequencer unregistered, because the sequencer registers
  // it in the setup cycle together with its own start values.
  assign addr_seq_range_empty_next = issue_addr_row_first > issue_addr_row_last
      || issue_addr_row_first > ROW_MAX;

  // element direction and the row one step before its end
  logic down_q;
  logic [ROW_W-1:0] row_before_stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_q <= 1'b0;
      row_before_stop_q <= '0;
    end else if (run_en && seq_addr_load) begin
      down_q <= seq_addr_load_down;
      row_before_stop_q <= seq_addr_load_down ? range_first_inc_q : range_last_dec_q;
    end
  end

  // Position stepping. On a two-port macro these registers run one position ahead of the
  // issued one, so that a write's concurrent read finds the next position in registers.
  logic [ROW_W-1:0] row_q;
  logic [COL_W-1:0] col_q;
  logic [ADDR_W-1:0] addr_q;
  logic row_at_stop_q;
  logic col_at_stop_q;

  logic [ROW_W-1:0] row_next;
  logic [COL_W-1:0] col_next;
  logic row_at_stop_next;
  logic col_at_stop_next;
  logic [ROW_W-1:0] row_stepped;
  logic [COL_W-1:0] col_stepped;
  logic [ROW_W-1:0] row_start;
  logic [COL_W-1:0] col_start;
  logic row_reaches_stop;
  logic col_reaches_stop;
  logic row_carry;
  logic [ROW_W-1:0] row_load;
  logic [COL_W-1:0] col_load;
  logic row_at_stop_load;
  logic col_at_stop_load;

  assign row_stepped = down_q ? row_q - ROW_W'(1) : row_q + ROW_W'(1);
  assign col_stepped = (down_q ? col_q - COL_W'(1) : col_q + COL_W'(1)) & COL_MAX;
  assign row_start = down_q ? range_last_q : range_first_q;
  assign col_start = down_q ? COL_MAX : '0;
  assign row_reaches_stop = row_q == row_before_stop_q;
  assign col_reaches_stop = col_q == (down_q ? COL_W'(1) : COL_MAX_DEC);

  // the slow counter moves when the fast one wraps
  assign row_carry = col_fast_q ? col_at_stop_q : 1'b1;

  always_comb begin
    row_next = row_q;
    col_next = col_q;
    row_at_stop_next = row_at_stop_q;
    col_at_stop_next = col_at_stop_q;

    if (seq_addr_load) begin
      row_next = row_load;
      col_next = col_load;
      row_at_stop_next = row_at_stop_load;
      col_at_stop_next = col_at_stop_load;
    end else if (seq_addr_step) begin
      if (col_fast_q) begin
        if (col_at_stop_q) begin
          col_next = col_start;
          col_at_stop_next = SINGLE_COL;
        end else begin
          col_next = col_stepped;
          col_at_stop_next = col_reaches_stop;
        end
      end else if (row_at_stop_q) begin
        col_next = col_stepped;
        col_at_stop_next = col_reaches_stop;
      end

      if (row_carry) begin
        if (!col_fast_q && row_at_stop_q) begin
          row_next = row_start;
          row_at_stop_next = range_single_q;
        end else begin
          row_next = row_stepped;
          row_at_stop_next = row_reaches_stop;
        end
      end
    end
  end

  // Physical position to pin address, wiring and inverters only. The first map takes the
  // stepped position, the second the start of an element on a two-port macro.
  localparam int unsigned MAPS = TWO_PORT ? 2 : 1;

  logic [MAPS-1:0][ROW_W-1:0] map_row;
  logic [MAPS-1:0][COL_W-1:0] map_col;
  logic [MAPS-1:0][ADDR_W-1:0] map_addr;
  logic [ADDR_W-1:0] addr_next;

  for (genvar map = 0; map < MAPS; map++) begin : g_map
    logic [ROW_W-1:0] logical_row;
    logic [COL_W-1:0] logical_col;

    for (genvar bit_index = 0; bit_index < ROW_W; bit_index++) begin : g_row_map
      if (bit_index < int'(CFG.scramble.row_bits)) begin : g_scrambled
        localparam int unsigned SOURCE = int'(CFG.scramble.row_sel[bit_index]);
        assign logical_row[bit_index] = map_row[map][SOURCE] ^ CFG.scramble.row_inv[bit_index];
      end else begin : g_straight
        assign logical_row[bit_index] = map_row[map][bit_index];
      end
    end

    for (genvar bit_index = 0; bit_index < COL_W; bit_index++) begin : g_col_map
      if (bit_index < COL_BITS) begin : g_scrambled
        localparam int unsigned SOURCE = int'(CFG.scramble.col_sel[bit_index]);
        assign logical_col[bit_index] = map_col[map][SOURCE] ^ CFG.scramble.col_inv[bit_index];
      end else begin : g_unused
        assign logical_col[bit_index] = 1'b0;
      end
    end

    assign map_addr[map] = ADDR_W'(logical_row) << COL_BITS | ADDR_W'(logical_col);
  end

  // a single column select leaves the column map unused
  logic map_col_unused;

  assign map_col_unused = ^map_col;
  assign map_row[0] = row_next;
  assign map_col[0] = col_next;
  assign addr_next = map_addr[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
      col_q <= '0;
      addr_q <= '0;
      row_at_stop_q <= 1'b0;
      col_at_stop_q <= 1'b0;
    end else if (run_en && (seq_addr_load || seq_addr_step)) begin
      row_q <= row_next;
      col_q <= col_next;
      addr_q <= addr_next;
      row_at_stop_q <= row_at_stop_next;
      col_at_stop_q <= col_at_stop_next;
    end
  end

  if (TWO_PORT) begin : g_ahead
    // second position of the element, from registers of the range
    logic move_row_q;
    logic range_double_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        move_row_q <= 1'b0;
        range_double_q <= 1'b0;
      end else if (run_en && issue_addr_setup) begin
        move_row_q <= issue_addr_col_fast ? SINGLE_COL
            : last_clipped ? issue_addr_row_first != ROW_MAX
                           : issue_addr_row_first != issue_addr_row_last;
        range_double_q <= last_clipped ? ROWS > 1 && issue_addr_row_first == ROW_MAX_DEC
                                       : issue_addr_row_first + ROW_W'(1) == issue_addr_row_last;
      end
    end

    always_comb begin
      if (move_row_q) begin
        row_load = seq_addr_load_down ? range_last_dec_q : range_first_inc_q;
        col_load = seq_addr_load_down ? COL_MAX : '0;
        row_at_stop_load = range_double_q;
        col_at_stop_load = SINGLE_COL;
      end else begin
        row_load = seq_addr_load_down ? range_last_q : range_first_q;
        col_load = (seq_addr_load_down ? COL_MAX_DEC : COL_W'(1)) & COL_MAX;
        row_at_stop_load = range_single_q;
        col_at_stop_load = COL_BITS == 1;
      end
    end

    // issued position, one step behind
    logic [ROW_W-1:0] issue_row_q;
    logic [COL_W-1:0] issue_col_q;
    logic [ADDR_W-1:0] issue_addr_q;
    logic issue_last_q;
    logic [ROW_W-1:0] start_row;
    logic [COL_W-1:0] start_col;

    assign start_row = seq_addr_load_down ? range_last_q : range_first_q;
    assign start_col = seq_addr_load_down ? COL_MAX : '0;
    assign map_row[MAPS-1] = start_row;
    assign map_col[MAPS-1] = start_col;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issue_row_q  <= '0;
        issue_col_q  <= '0;
        issue_addr_q <= '0;
        issue_last_q <= 1'b0;
      end else if (run_en && seq_addr_load) begin
        issue_row_q  <= start_row;
        issue_col_q  <= start_col;
        issue_addr_q <= map_addr[MAPS-1];
        issue_last_q <= range_single_q && SINGLE_COL;
      end else if (run_en && seq_addr_step) begin
        issue_row_q  <= row_q;
        issue_col_q  <= col_q;
        issue_addr_q <= addr_q;
        issue_last_q <= row_at_stop_q && col_at_stop_q;
      end
    end

    assign addr_seq_elem_end = issue_last_q;
    assign addr_issue_row = issue_row_q;
    assign addr_issue_col = issue_col_q;
    assign addr_issue_addr = issue_addr_q;
    assign addr_issue_next_row = row_q;
    assign addr_issue_next_col = col_q;
    assign addr_issue_next_addr = addr_q;
  end else begin : g_current
    assign row_load = seq_addr_load_down ? range_last_q : range_first_q;
    assign col_load = seq_addr_load_down ? COL_MAX : '0;
    assign row_at_stop_load = range_single_q;
    assign col_at_stop_load = SINGLE_COL;

    assign addr_seq_elem_end = row_at_stop_q && col_at_stop_q;
    assign addr_issue_row = row_q;
    assign addr_issue_col = col_q;
    assign addr_issue_addr = addr_q;
    assign addr_issue_next_row = '0;
    assign addr_issue_next_col = '0;
    assign addr_issue_next_addr = '0;
  end

endmodule
