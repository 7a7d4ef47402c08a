module gmb_tb_cover_wrap
  import gmb_pkg::*;
  import gmb_tb_cover_pkg::*;
#(
    parameter int unsigned MACRO_INDEX = 0
) (
    input logic clk,
    input logic lane_run,
    input logic lane_down,
    input logic elem_pause,
    input logic elem_done,
    input logic elem_end,
    input logic test_mode,
    input logic win_stall,
    input logic hold,
    input logic func_ce,
    input logic func_stall
);

  timeunit 1ps; timeprecision 1ps;

  collar_mode_e mode;

  always_comb begin
    if (test_mode) mode = COLLAR_TEST;
    else if (win_stall) mode = COLLAR_WINDOW;
    else if (hold) mode = COLLAR_HOLD;
    else mode = COLLAR_FUNC;
  end

  always @(posedge clk) begin
    gmb_tb_cover_pkg::lane_run[MACRO_INDEX] <= lane_run;
    gmb_tb_cover_pkg::lane_down[MACRO_INDEX] <= lane_down;
    gmb_tb_cover_pkg::lane_boundary[MACRO_INDEX] <= elem_done && !elem_pause;
    gmb_tb_cover_pkg::lane_pause[MACRO_INDEX] <= elem_pause;
    gmb_tb_cover_pkg::lane_last[MACRO_INDEX] <= elem_end && !elem_pause;
    gmb_tb_cover_pkg::func_held[MACRO_INDEX] <= func_ce && func_stall;
    gmb_tb_cover_pkg::collar_mode[MACRO_INDEX] <= mode;
  end

endmodule
