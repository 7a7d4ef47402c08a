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
    output logic [ADDR_W-1:0] addr_issue_addr
);

  localparam int unsigned COL_BITS = int'(CFG.col_mux_log2);
  localparam int unsigned ROWS = int'(CFG.depth) >> COL_BITS;
  localparam logic [ROW_W-1:0] ROW_MAX = ROW_W'(ROWS > 0 ? ROWS - 1 : 0);
  localparam logic [ROW_W-1:0] ROW_MAX_DEC = ROW_W'(ROWS > 1 ? ROWS - 2 : 0);
  localparam logic [COL_W-1:0] COL_MAX = COL_W'((1 << COL_BITS) - 1);
  localparam logic [COL_W-1:0] COL_MAX_DEC = COL_W'(COL_BITS > 0 ? (1 << COL_BITS) - 2 : 0);
  localparam bit SINGLE_COL = COL_BITS == 0;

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

  // position stepping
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
      row_next = seq_addr_load_down ? range_last_q : range_first_q;
      col_next = seq_addr_load_down ? COL_MAX : '0;
      row_at_stop_next = range_single_q;
      col_at_stop_next = SINGLE_COL;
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

  // physical position to pin address, wiring and inverters only
  logic [ ROW_W-1:0] logical_row;
  logic [ COL_W-1:0] logical_col;
  logic [ADDR_W-1:0] addr_next;

  for (genvar bit_index = 0; bit_index < ROW_W; bit_index++) begin : g_row_map
    if (bit_index < int'(CFG.scramble.row_bits)) begin : g_scrambled
      localparam int unsigned SOURCE = int'(CFG.scramble.row_sel[bit_index]);
      assign logical_row[bit_index] = row_next[SOURCE] ^ CFG.scramble.row_inv[bit_index];
    end else begin : g_straight
      assign logical_row[bit_index] = row_next[bit_index];
    end
  end

  for (genvar bit_index = 0; bit_index < COL_W; bit_index++) begin : g_col_map
    if (bit_index < COL_BITS) begin : g_scrambled
      localparam int unsigned SOURCE = int'(CFG.scramble.col_sel[bit_index]);
      assign logical_col[bit_index] = col_next[SOURCE] ^ CFG.scramble.col_inv[bit_index];
    end else begin : g_unused
      assign logical_col[bit_index] = 1'b0;
    end
  end

  assign addr_next = ADDR_W'(logical_row) << COL_BITS | ADDR_W'(logical_col);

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

  assign addr_seq_elem_end = row_at_stop_q && col_at_stop_q;
  assign addr_issue_row = row_q;
  assign addr_issue_col = col_q;
  assign addr_issue_addr = addr_q;

endmodule
