package gmb_chk_pkg;
  import gmb_pkg::*;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } gmb_position_t;

  // logical address of a physical position by the scramble rule
  function automatic logic [ADDR_W-1:0] scramble_addr(gmb_macro_cfg_t cfg, logic [ROW_W-1:0] row,
                                                      logic [COL_W-1:0] col);
    logic [ROW_W-1:0] logical_row;
    logic [COL_W-1:0] logical_col;
    logical_row = row;
    for (int unsigned j = 0; j < SCR_ROW_BITS_MAX; j++) begin
      if (j < int'(cfg.scramble.row_bits)) begin
        logical_row[j] = row[cfg.scramble.row_sel[j]] ^ cfg.scramble.row_inv[j];
      end
    end
    logical_col = '0;
    for (int unsigned j = 0; j < COL_W; j++) begin
      if (j < int'(cfg.col_mux_log2)) begin
        logical_col[j] = col[cfg.scramble.col_sel[j]] ^ cfg.scramble.col_inv[j];
      end
    end
    return ADDR_W'(logical_row) * (ADDR_W'(1) << cfg.col_mux_log2) + ADDR_W'(logical_col);
  endfunction

  // position after (row, col) in an element's order over rows first to last; undefined
  // after the element's last position
  function automatic gmb_position_t order_step(gmb_macro_cfg_t cfg, logic [ROW_W-1:0] row,
                                               logic [COL_W-1:0] col, logic col_fast, logic down,
                                               logic [ROW_W-1:0] first, logic [ROW_W-1:0] last);
    logic [COL_W-1:0] col_max;
    logic row_wrap;
    logic col_wrap;
    gmb_position_t step;
    col_max  = COL_W'((1 << int'(cfg.col_mux_log2)) - 1);
    row_wrap = row == (down ? first : last);
    col_wrap = col == (down ? '0 : col_max);
    step.row = row;
    step.col = col;
    if (col_fast) begin
      step.col = col_wrap ? (down ? col_max : '0) : (down ? col - 1'b1 : col + 1'b1);
      if (col_wrap) step.row = down ? row - 1'b1 : row + 1'b1;
    end else begin
      step.row = row_wrap ? (down ? last : first) : (down ? row - 1'b1 : row + 1'b1);
      if (row_wrap) step.col = down ? col - 1'b1 : col + 1'b1;
    end
    return step;
  endfunction

endpackage
