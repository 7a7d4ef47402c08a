module gmb_data_gen
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    // only the lowest row and column bits select a pattern
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ROW_W-1:0] data_row,
    input logic [COL_W-1:0] data_col,
    /* verilator lint_on UNUSEDSIGNAL */
    input gmb_bg_e data_bg,
    input logic [WALK_W-1:0] data_walk,
    input logic data_invert,
    input logic data_coded,
    output logic [DATA_W-1:0] data_word
);

  localparam logic [DATA_W:0] WIDTH_ONE = 1;
  localparam logic [DATA_W-1:0] WIDTH_MASK = DATA_W'((WIDTH_ONE << CFG.width) - 1'b1);
  // the data bits of an ecc entry, whose encoder adds the check bits
  localparam logic [DATA_W-1:0] CODED_MASK = DATA_W'((WIDTH_ONE << CFG.data_width) - 1'b1);
  // bits whose bit line i x M is odd at column select 0
  localparam logic [DATA_W-1:0] LINE_ODD = CFG.col_mux_log2 == '0 ? {(DATA_W / 2) {2'b10}} : '0;

  logic [DATA_W-1:0] line_parity;
  logic [DATA_W-1:0] walk_onehot;
  logic [DATA_W-1:0] background;
  logic [DATA_W-1:0] word_mask;

  assign line_parity = LINE_ODD ^ {DATA_W{data_col[0]}};

  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_walk
    assign walk_onehot[bit_index] = data_walk == WALK_W'(bit_index);
  end

  always_comb begin
    case (data_bg)
      BG_CHECKER: background = line_parity ^ {DATA_W{data_row[0]}};
      BG_ROW_STRIPE: background = {DATA_W{data_row[0]}};
      BG_COL_STRIPE: background = line_parity;
      BG_WALK1: background = walk_onehot;
      BG_WALK0: background = ~walk_onehot;
      default: background = '0;
    endcase
  end

  assign word_mask = (cfg_ecc(CFG) && data_coded) ? CODED_MASK : WIDTH_MASK;
  assign data_word = (background ^ {DATA_W{data_invert}}) & word_mask;

endmodule
