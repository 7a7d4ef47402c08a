package gmb_fv_pkg;
  import gmb_pkg::*;

  // macro entry of the concurrent-read harnesses, 8 bits at read latency 1: geometry 0 is
  // 4 rows x mux 1, 1 is 6 rows x mux 2, 2 is 3 rows x mux 4
  function automatic gmb_macro_cfg_t make_cfg(int unsigned geometry, int unsigned ports);
    gmb_macro_cfg_t cfg;
    int unsigned col_bits;
    int unsigned rows;
    col_bits = geometry;
    rows = geometry == 0 ? 4 : geometry == 1 ? 6 : 3;
    cfg = '0;
    cfg.depth = DEPTH_W'(rows << col_bits);
    cfg.width = WIDTH_W'(8);
    cfg.col_mux_log2 = COL_MUX_LOG2_W'(col_bits);
    cfg.read_latency = RL_W'(1);
    cfg.ports = PORTS_W'(ports);
    cfg.weight = WEIGHT_W'(1);
    cfg.weight_concurrent = WEIGHT_W'(ports);

    // scrambled rows where the row count allows it, inverted or swapped column selects
    if (geometry == 2) begin
      cfg.scramble.col_sel[0] = 2'd1;
      cfg.scramble.col_sel[1] = 2'd0;
      cfg.scramble.col_inv[0] = 1'b1;
    end else begin
      cfg.scramble.row_bits   = SCR_ROW_BITS_W'(1);
      cfg.scramble.row_sel[0] = 3'd0;
      cfg.scramble.row_inv[0] = 1'b1;
      if (col_bits != 0) begin
        cfg.scramble.col_sel[0] = 2'd0;
        cfg.scramble.col_inv[0] = 1'b1;
      end
    end
    return cfg;
  endfunction

endpackage
