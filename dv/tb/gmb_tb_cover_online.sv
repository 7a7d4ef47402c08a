module gmb_tb_cover_online
  import gmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic func_rst_n,
    input logic [2:0] state,
    input logic [2:0] phase,
    input logic [MACRO_IDX_W-1:0] macro
);

  timeunit 1ps; timeprecision 1ps;

  import gmb_tb_cover_pkg::*;

  // engine states and sequencer phases as gmb_online and gmb_online_pkg number them
  localparam logic [2:0] STATE_REQ = 3'd2;
  localparam logic [2:0] STATE_RUN = 3'd3;
  localparam logic [2:0] STATE_DRAIN = 3'd4;
  localparam logic [2:0] STATE_RESTORE = 3'd5;
  localparam logic [2:0] STATE_CLOSE = 3'd6;

  window_phase_e window_phase;
  window_event_e window_event;
  logic rst_q = 1'b1;
  logic func_rst_q = 1'b1;
  logic held_q = 1'b0;
  logic held;

  covergroup window_cg;
    cp_phase: coverpoint window_phase {
      bins req = {WINDOW_REQ};
      bins predict = {WINDOW_PREDICT};
      bins elem0 = {WINDOW_ELEM0};
      bins elem1 = {WINDOW_ELEM1};
      bins elem2 = {WINDOW_ELEM2};
      bins elem3 = {WINDOW_ELEM3};
      bins elem4 = {WINDOW_ELEM4};
      bins restore = {WINDOW_RESTORE};
    }
    cp_event: coverpoint window_event {
      bins rst = {WINDOW_RST}; bins func_rst = {WINDOW_FUNC_RST}; bins burst = {WINDOW_BURST};
    }
    x_phase_event: cross cp_phase, cp_event;
  endgroup

  window_cg window = new();

  always_comb begin
    case (state)
      STATE_REQ: window_phase = WINDOW_REQ;
      STATE_RUN, STATE_DRAIN:
      window_phase = (phase > 3'd6) ? WINDOW_NONE : window_phase_e'(4'(phase) + 4'd1);
      STATE_RESTORE, STATE_CLOSE: window_phase = WINDOW_RESTORE;
      default: window_phase = WINDOW_NONE;
    endcase
  end

  assign held = func_held[macro];

  always @(posedge clk) begin
    rst_q <= rst_n;
    func_rst_q <= func_rst_n;
    held_q <= held;
    if (window_phase != WINDOW_NONE) begin
      if (rst_q && !rst_n) begin
        window_event = WINDOW_RST;
        window.sample();
      end
      if (func_rst_q && !func_rst_n) begin
        window_event = WINDOW_FUNC_RST;
        window.sample();
      end
      if (!held_q && held) begin
        window_event = WINDOW_BURST;
        window.sample();
      end
    end
  end

endmodule
