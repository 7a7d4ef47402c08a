package tb_lane_pkg;

  import gmb_pkg::*;

  // macros under test
  localparam gmb_scramble_t SCRAMBLE_NONE = '{
      row_bits: 4'd0,
      row_sel: '{3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0},
      row_inv: 8'h00,
      col_sel: '{2'd2, 2'd1, 2'd0},
      col_inv: 3'h0
  };

  function automatic gmb_macro_cfg_t tb_cfg(int unsigned index);
    gmb_macro_cfg_t cfg;
    cfg = '0;
    cfg.scramble = SCRAMBLE_NONE;
    cfg.weight = 8'd1;
    case (index)
      0: begin
        cfg.depth = 15'd64;
        cfg.width = 8'd8;
        cfg.col_mux_log2 = 2'd0;
        cfg.read_latency = 2'd1;
      end
      1: begin
        cfg.depth = 15'd128;
        cfg.width = 8'd144;
        cfg.col_mux_log2 = 2'd1;
        cfg.read_latency = 2'd2;
      end
      2: begin
        cfg.depth = 15'd96;
        cfg.width = 8'd40;
        cfg.col_mux_log2 = 2'd2;
        cfg.read_latency = 2'd1;
      end
      // two-port, scrambled rows and columns
      3: begin
        cfg.depth = 15'd128;
        cfg.width = 8'd16;
        cfg.col_mux_log2 = 2'd2;
        cfg.read_latency = 2'd2;
        cfg.ports = 2'd2;
        cfg.scramble.row_bits = 4'd3;
        cfg.scramble.row_sel[0] = 3'd2;
        cfg.scramble.row_sel[1] = 3'd0;
        cfg.scramble.row_sel[2] = 3'd1;
        cfg.scramble.row_inv = 8'h05;
        cfg.scramble.col_sel[0] = 2'd1;
        cfg.scramble.col_sel[1] = 2'd0;
        cfg.scramble.col_inv = 3'h1;
      end
      default: begin
        cfg.depth = 15'd64;
        cfg.width = 8'd8;
        cfg.col_mux_log2 = 2'd0;
        cfg.read_latency = 2'd1;
        cfg.ports = 2'd2;
      end
    endcase
    cfg.weight_concurrent = cfg.weight;
    return cfg;
  endfunction

  // logical address of a physical position, bit by bit as the specification gives it
  function automatic int unsigned tb_logical_addr(gmb_macro_cfg_t cfg, int unsigned row,
                                                  int unsigned col);
    int unsigned logical_row;
    int unsigned logical_col;
    int unsigned col_bits;
    col_bits = int'(cfg.col_mux_log2);
    logical_row = row;
    for (int unsigned j = 0; j < int'(cfg.scramble.row_bits); j++) begin
      logical_row[j] = row[cfg.scramble.row_sel[j]] ^ cfg.scramble.row_inv[j];
    end
    logical_col = 0;
    for (int unsigned j = 0; j < col_bits; j++) begin
      logical_col[j] = col[cfg.scramble.col_sel[j]] ^ cfg.scramble.col_inv[j];
    end
    return logical_row * cfg_col_mux(cfg) + logical_col;
  endfunction

  // Background word of the specification, bits at and above the width are 0. A coded word
  // of an ecc entry holds its data bits only.
  function automatic logic [DATA_W-1:0] tb_background(gmb_macro_cfg_t cfg, int unsigned row,
                                                      int unsigned col, gmb_bg_e bg,
                                                      int unsigned walk, logic invert,
                                                      logic coded = 1'b0);
    logic [DATA_W-1:0] word;
    int unsigned line;
    int unsigned bits;
    word = '0;
    bits = (coded && cfg.data_width != '0) ? int'(cfg.data_width) : int'(cfg.width);
    for (int unsigned bit_idx = 0; bit_idx < bits; bit_idx++) begin
      line = bit_idx * cfg_col_mux(cfg) + col;
      case (bg)
        BG_SOLID: word[bit_idx] = 1'b0;
        BG_CHECKER: word[bit_idx] = 1'((line + row) % 2);
        BG_ROW_STRIPE: word[bit_idx] = 1'(row % 2);
        BG_COL_STRIPE: word[bit_idx] = 1'(line % 2);
        BG_WALK1: word[bit_idx] = (bit_idx == walk);
        BG_WALK0: word[bit_idx] = (bit_idx != walk);
        default: word[bit_idx] = 1'b0;
      endcase
      word[bit_idx] = word[bit_idx] ^ invert;
    end
    return word;
  endfunction

endpackage
