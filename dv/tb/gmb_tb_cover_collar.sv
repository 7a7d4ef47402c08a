module gmb_tb_cover_collar (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic win_stall,
    input logic hold
);

  timeunit 1ps; timeprecision 1ps;

  import gmb_tb_cover_pkg::*;

  collar_mode_e mode;
  collar_mode_e mode_q = COLLAR_FUNC;
  logic [5:0] change;

  covergroup mode_change_cg;
    cp_change: coverpoint change {
      bins func_to_test = {{COLLAR_FUNC, COLLAR_TEST}};
      bins test_to_func = {{COLLAR_TEST, COLLAR_FUNC}};
      bins func_to_window = {{COLLAR_FUNC, COLLAR_WINDOW}};
      bins window_to_func = {{COLLAR_WINDOW, COLLAR_FUNC}};
      bins func_to_hold = {{COLLAR_FUNC, COLLAR_HOLD}};
      bins hold_to_func = {{COLLAR_HOLD, COLLAR_FUNC}};
      bins hold_to_test = {{COLLAR_HOLD, COLLAR_TEST}};
      bins test_to_hold = {{COLLAR_TEST, COLLAR_HOLD}};
      bins window_to_hold = {{COLLAR_WINDOW, COLLAR_HOLD}};
      bins hold_to_window = {{COLLAR_HOLD, COLLAR_WINDOW}};
    }
  endgroup

  mode_change_cg mode_change = new();

  always_comb begin
    if (test_mode) mode = COLLAR_TEST;
    else if (win_stall) mode = COLLAR_WINDOW;
    else if (hold) mode = COLLAR_HOLD;
    else mode = COLLAR_FUNC;
  end

  always @(posedge clk) begin
    mode_q <= mode;
    if (rst_n && mode != mode_q) begin
      change = {mode_q, mode};
      mode_change.sample();
    end
  end

endmodule
