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
      // ecc entries: D = 32, 8, 16 (two-port, scrambled) and 135
      5: begin
        cfg.depth = 15'd64;
        cfg.width = 8'd39;
        cfg.data_width = 8'd32;
        cfg.col_mux_log2 = 2'd1;
        cfg.read_latency = 2'd2;
      end
      6: begin
        cfg.depth = 15'd96;
        cfg.width = 8'd13;
        cfg.data_width = 8'd8;
        cfg.col_mux_log2 = 2'd0;
        cfg.read_latency = 2'd1;
      end
      7: begin
        cfg.depth = 15'd128;
        cfg.width = 8'd22;
        cfg.data_width = 8'd16;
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
      8: begin
        cfg.depth = 15'd32;
        cfg.width = 8'd144;
        cfg.data_width = 8'd135;
        cfg.col_mux_log2 = 2'd0;
        cfg.read_latency = 2'd2;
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
  function automatic logic [DATA_W-1:0] tb_background(
      gmb_macro_cfg_t cfg, int unsigned row, int unsigned col, gmb_bg_e bg, int unsigned walk,
      logic invert, logic coded = 1'b0);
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

  // Code of ecc entries from the specification's rule, kept apart from the RTL codec. Data
  // bit j takes the j-th vector of odd weight 3 or more by weight and then value, check bit k
  // the unit vector k.
  typedef logic [DATA_W-1:0][SYND_W-1:0] tb_columns_t;

  function automatic int unsigned tb_check_bits(int unsigned data_bits);
    int unsigned check;
    check = 1;
    while ((1 << (check - 1)) < data_bits + check) check++;
    return check;
  endfunction

  function automatic tb_columns_t tb_columns(gmb_macro_cfg_t cfg);
    tb_columns_t columns;
    int unsigned data_bits;
    int unsigned check;
    int unsigned found;
    int unsigned weight;
    columns   = '0;
    data_bits = int'(cfg.data_width);
    if (data_bits == 0) return columns;
    check = tb_check_bits(data_bits);
    found = 0;
    for (int unsigned target = 3; target <= check; target += 2) begin
      for (int unsigned value = 0; value < (1 << check); value++) begin
        weight = 0;
        for (int unsigned bit_idx = 0; bit_idx < check; bit_idx++) weight += (value >> bit_idx) & 1;
        if (weight == target && found < data_bits) begin
          columns[found] = SYND_W'(value);
          found++;
        end
      end
    end
    for (int unsigned bit_idx = 0; bit_idx < check; bit_idx++) begin
      columns[data_bits+bit_idx] = SYND_W'(1) << bit_idx;
    end
    return columns;
  endfunction

  // the column table of tb_columns, computed once by the caller
  function automatic logic [SYND_W-1:0] tb_syndrome(gmb_macro_cfg_t cfg, tb_columns_t columns,
                                                    logic [DATA_W-1:0] raw);
    logic [SYND_W-1:0] syndrome;
    syndrome = '0;
    for (int unsigned bit_idx = 0; bit_idx < int'(cfg.width); bit_idx++) begin
      if (raw[bit_idx]) syndrome ^= columns[bit_idx];
    end
    return syndrome;
  endfunction

  // raw word of D data bits: the check bits make the syndrome 0
  function automatic logic [DATA_W-1:0] tb_encode(gmb_macro_cfg_t cfg, tb_columns_t columns,
                                                  logic [DATA_W-1:0] data);
    logic [DATA_W-1:0] raw;
    logic [SYND_W-1:0] check;
    raw = '0;
    for (int unsigned bit_idx = 0; bit_idx < int'(cfg.data_width); bit_idx++) begin
      raw[bit_idx] = data[bit_idx];
    end
    check = tb_syndrome(cfg, columns, raw);
    for (int unsigned bit_idx = 0; bit_idx < int'(cfg.width - cfg.data_width); bit_idx++) begin
      raw[int'(cfg.data_width)+bit_idx] = check[bit_idx];
    end
    return raw;
  endfunction

  function automatic void tb_decode(gmb_macro_cfg_t cfg, tb_columns_t columns,
                                    logic [DATA_W-1:0] raw, output logic [DATA_W-1:0] data,
                                    output logic [SYND_W-1:0] syndrome,
                                    output gmb_ecc_class_e ecc_class);
    syndrome = tb_syndrome(cfg, columns, raw);
    data = '0;
    for (int unsigned bit_idx = 0; bit_idx < int'(cfg.data_width); bit_idx++) begin
      data[bit_idx] = raw[bit_idx];
    end
    ecc_class = (syndrome == '0) ? CLASS_NONE : CLASS_UNCORRECTABLE;
    for (int unsigned bit_idx = 0; bit_idx < int'(cfg.width); bit_idx++) begin
      if (syndrome != '0 && columns[bit_idx] == syndrome) begin
        ecc_class = CLASS_CORRECTED;
        if (bit_idx < int'(cfg.data_width)) data[bit_idx] = ~data[bit_idx];
      end
    end
  endfunction

endpackage
