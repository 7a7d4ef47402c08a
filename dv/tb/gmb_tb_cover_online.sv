module gmb_tb_cover_online
  import gmb_pkg::*;
  import gmb_tb_cover_pkg::*;
#(
    parameter int unsigned CTRL_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic func_rst_n,
    input logic [2:0] state,
    input logic [2:0] phase,
    input logic [MACRO_IDX_W-1:0] macro,
    input logic release_done,
    input logic release_restored
);

  timeunit 1ps; timeprecision 1ps;

  // engine states and sequencer phases as gmb_online and gmb_online_pkg number them
  localparam logic [2:0] STATE_REQ = 3'd2;
  localparam logic [2:0] STATE_RUN = 3'd3;
  localparam logic [2:0] STATE_DRAIN = 3'd4;
  localparam logic [2:0] STATE_RESTORE = 3'd5;
  localparam logic [2:0] STATE_CLOSE = 3'd6;

  window_phase_e window_phase;

  always_comb begin
    case (state)
      STATE_REQ: window_phase = WINDOW_REQ;
      STATE_RUN, STATE_DRAIN:
      window_phase = (phase > 3'd5) ? WINDOW_RESTORE : window_phase_e'(4'(phase) + 4'd1);
      STATE_RESTORE, STATE_CLOSE: window_phase = WINDOW_RESTORE;
      default: window_phase = WINDOW_NONE;
    endcase
  end

  always @(posedge clk) begin
    gmb_tb_cover_pkg::window_phase[CTRL_INDEX] <= window_phase;
    gmb_tb_cover_pkg::window_rst_n[CTRL_INDEX] <= rst_n;
    gmb_tb_cover_pkg::window_func_rst_n[CTRL_INDEX] <= func_rst_n;
    gmb_tb_cover_pkg::window_macro[CTRL_INDEX] <= macro;
    gmb_tb_cover_pkg::window_done[CTRL_INDEX] <= release_done;
    gmb_tb_cover_pkg::window_restored[CTRL_INDEX] <= release_restored;
  end

endmodule
