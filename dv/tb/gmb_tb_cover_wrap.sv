module gmb_tb_cover_wrap
  import gmb_pkg::*;
#(
    parameter int unsigned MACRO_INDEX = 0
) (
    input logic clk,
    input logic lane_run,
    input logic lane_down,
    input logic func_ce,
    input logic func_stall
);

  timeunit 1ps; timeprecision 1ps;

  always @(posedge clk) begin
    gmb_tb_cover_pkg::lane_run[MACRO_INDEX]  <= lane_run;
    gmb_tb_cover_pkg::lane_down[MACRO_INDEX] <= lane_down;
    gmb_tb_cover_pkg::func_held[MACRO_INDEX] <= func_ce && func_stall;
  end

endmodule
