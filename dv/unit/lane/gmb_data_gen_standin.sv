// behavioural stand-in for the lane unit test only
module gmb_data_gen
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic [ROW_W-1:0] data_row,
    input logic [COL_W-1:0] data_col,
    input gmb_bg_e data_bg,
    input logic [WALK_W-1:0] data_walk,
    input logic data_invert,
    input logic data_coded,
    output logic [DATA_W-1:0] data_word
);

  assign data_word = tb_lane_pkg::tb_background(
      CFG, int'(data_row), int'(data_col), data_bg, int'(data_walk), data_invert, data_coded
  );

endmodule
