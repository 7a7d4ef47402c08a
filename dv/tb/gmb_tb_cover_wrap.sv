module gmb_tb_cover_wrap
  import gmb_pkg::*;
  import gmb_tb_cover_pkg::*;
#(
    parameter int unsigned MACRO_INDEX = 0
) (
    input logic clk,
    input logic lane_run,
    input logic lane_down,
    input logic issue_run_en,
    input gmb_issue_t issue_op,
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

  // concurrent reads next to the element boundaries of the run
  logic issue_fire;
  logic cread_fire;
  logic elem_new;
  boundary_e boundary;
  logic seen_q = 1'b0;
  logic [ELEM_IDX_W-1:0] elem_q = '0;
  logic [WALK_W-1:0] pass_q = '0;
  logic down_q = 1'b0;
  logic elem_cread_q = 1'b0;
  logic first_wait_q = 1'b0;
  boundary_e boundary_q = BOUNDARY_ELEMENT;

  assign issue_fire = lane_run && issue_run_en && issue_op.valid;
  assign cread_fire = issue_fire && issue_op.cread;
  assign elem_new   = issue_fire && seen_q && (issue_op.elem != elem_q || issue_op.walk != pass_q);

  always_comb begin
    if (issue_op.walk != pass_q) boundary = BOUNDARY_PASS;
    else if (lane_down != down_q) boundary = BOUNDARY_DIRECTION;
    else boundary = BOUNDARY_ELEMENT;
  end

  always @(posedge clk) begin
    gmb_tb_cover_pkg::cread_last[MACRO_INDEX] <= elem_new && elem_cread_q;
    gmb_tb_cover_pkg::cread_last_boundary[MACRO_INDEX] <= boundary;
    gmb_tb_cover_pkg::cread_first[MACRO_INDEX] <= cread_fire && (elem_new || first_wait_q);
    gmb_tb_cover_pkg::cread_first_boundary[MACRO_INDEX] <= elem_new ? boundary : boundary_q;
    if (!lane_run) begin
      seen_q <= 1'b0;
      elem_cread_q <= 1'b0;
      first_wait_q <= 1'b0;
    end else if (issue_fire) begin
      seen_q <= 1'b1;
      elem_q <= issue_op.elem;
      pass_q <= issue_op.walk;
      down_q <= lane_down;
      if (elem_new) boundary_q <= boundary;
      elem_cread_q <= cread_fire || (elem_cread_q && !elem_new);
      first_wait_q <= !cread_fire && (elem_new || first_wait_q);
    end
  end

  // the issue stage held by a drop of the run clock enable
  logic issue_run_en_q = 1'b0;

  always @(posedge clk) begin
    issue_run_en_q <= issue_run_en;
    gmb_tb_cover_pkg::lane_hold[MACRO_INDEX] <= issue_run_en_q && !issue_run_en && lane_run &&
        !elem_pause;
    gmb_tb_cover_pkg::lane_hold_cread_elem[MACRO_INDEX] <= elem_cread_q &&
        issue_op.elem == elem_q && issue_op.walk == pass_q;
    gmb_tb_cover_pkg::lane_hold_cread_op[MACRO_INDEX] <= issue_op.valid && issue_op.cread;
  end

endmodule
