package tb_online_pkg;

  import gmb_pkg::*;

  // five macros of controller 0 and one of controller 1, which the engine must leave alone
  localparam int unsigned NUM_MACROS = 6;
  localparam int unsigned MAX_DEPTH = 1024;

  function automatic gmb_macro_cfg_t tb_cfg(int unsigned index);
    gmb_macro_cfg_t cfg;
    cfg = '0;
    cfg.weight = 8'd1;
    for (int unsigned j = 0; j < SCR_ROW_BITS_MAX; j++) begin
      cfg.scramble.row_sel[j] = SCR_ROW_SEL_W'(j);
    end
    for (int unsigned j = 0; j < COL_W; j++) begin
      cfg.scramble.col_sel[j] = SCR_COL_SEL_W'(j);
    end
    case (index)
      0: begin
        cfg.depth = 15'd64;
        cfg.width = 8'd8;
        cfg.col_mux_log2 = 2'd0;
        cfg.read_latency = 2'd1;
      end
      1: begin
        cfg.ctrl = 3'd1;
        cfg.depth = 15'd128;
        cfg.width = 8'd16;
        cfg.col_mux_log2 = 2'd1;
        cfg.read_latency = 2'd1;
      end
      2: begin
        cfg.depth = 15'd200;
        cfg.width = 8'd72;
        cfg.col_mux_log2 = 2'd1;
        cfg.read_latency = 2'd2;
        cfg.scramble.row_bits = 4'd2;
        cfg.scramble.row_sel[0] = 3'd1;
        cfg.scramble.row_sel[1] = 3'd0;
        cfg.scramble.row_inv = 8'h02;
        cfg.scramble.col_inv = 3'h1;
      end
      3: begin
        cfg.depth = 15'd96;
        cfg.width = 8'd144;
        cfg.col_mux_log2 = 2'd2;
        cfg.read_latency = 2'd1;
        cfg.scramble.row_bits = 4'd3;
        cfg.scramble.row_sel[0] = 3'd2;
        cfg.scramble.row_sel[1] = 3'd0;
        cfg.scramble.row_sel[2] = 3'd1;
        cfg.scramble.row_inv = 8'h05;
        cfg.scramble.col_sel[0] = 2'd1;
        cfg.scramble.col_sel[1] = 2'd0;
        cfg.scramble.col_inv = 3'h2;
      end
      4: begin
        cfg.depth = 15'd1000;
        cfg.width = 8'd9;
        cfg.col_mux_log2 = 2'd3;
        cfg.read_latency = 2'd2;
        cfg.scramble.col_sel[0] = 2'd2;
        cfg.scramble.col_sel[1] = 2'd0;
        cfg.scramble.col_sel[2] = 2'd1;
        cfg.scramble.col_inv = 3'h4;
      end
      default: begin
        cfg.depth = 15'd320;
        cfg.width = 8'd33;
        cfg.col_mux_log2 = 2'd2;
        cfg.read_latency = 2'd2;
        cfg.scramble.row_bits = 4'd4;
        cfg.scramble.row_sel[0] = 3'd3;
        cfg.scramble.row_sel[1] = 3'd1;
        cfg.scramble.row_sel[2] = 3'd0;
        cfg.scramble.row_sel[3] = 3'd2;
        cfg.scramble.row_inv = 8'h06;
        cfg.scramble.col_sel[0] = 2'd1;
        cfg.scramble.col_sel[1] = 2'd0;
      end
    endcase
    return cfg;
  endfunction

  typedef gmb_macro_cfg_t [NUM_MACROS-1:0] tb_table_t;

  function automatic tb_table_t tb_table();
    tb_table_t table_cfg;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      table_cfg[macro] = tb_cfg(macro);
    end
    return table_cfg;
  endfunction

  localparam tb_table_t MACRO_CFG = tb_table();

  function automatic logic [DATA_W-1:0] width_mask(int unsigned macro);
    logic [DATA_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      mask[bit_index] = bit_index < int'(MACRO_CFG[macro].width);
    end
    return mask;
  endfunction

  // logical address of window position pos, from the addressing rules
  function automatic int unsigned pos_addr(int unsigned macro, int unsigned pos);
    gmb_macro_cfg_t cfg = MACRO_CFG[macro];
    int unsigned col_mux = 1 << cfg.col_mux_log2;
    int unsigned row = pos / col_mux;
    int unsigned col = pos % col_mux;
    int unsigned logical_row = row;
    int unsigned logical_col = 0;
    for (int unsigned j = 0; j < int'(cfg.scramble.row_bits); j++) begin
      logical_row[j] = row[cfg.scramble.row_sel[j]] ^ cfg.scramble.row_inv[j];
    end
    for (int unsigned j = 0; j < int'(cfg.col_mux_log2); j++) begin
      logical_col[j] = col[cfg.scramble.col_sel[j]] ^ cfg.scramble.col_inv[j];
    end
    return logical_row * col_mux + logical_col;
  endfunction

  typedef enum int {
    CELL_NONE,
    CELL_SA0,
    CELL_SA1,
    CELL_TF_UP,
    CELL_TF_DOWN,
    CELL_CF_INV,
    CELL_DECODER
  } tb_fault_e;

  // victim cell (addr, bit); the coupling and decoder faults act from aggressor
  typedef struct {
    tb_fault_e   kind;
    int unsigned addr;
    int unsigned bit_index;
    int unsigned aggressor;
  } tb_fault_t;

endpackage
