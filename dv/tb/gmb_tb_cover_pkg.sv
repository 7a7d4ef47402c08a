package gmb_tb_cover_pkg;
  import gmb_pkg::*;

  // written by the monitors bound into the design, read by the cover groups
  logic [MACRO_MAX-1:0] lane_run;
  logic [MACRO_MAX-1:0] lane_down;
  logic [MACRO_MAX-1:0] func_held;
  logic log_stop;

  typedef enum logic [2:0] {
    COLLAR_FUNC   = 3'd0,
    COLLAR_TEST   = 3'd1,
    COLLAR_WINDOW = 3'd2,
    COLLAR_HOLD   = 3'd3
  } collar_mode_e;

  typedef enum logic [1:0] {
    BUDGET_FITS  = 2'd0,
    BUDGET_WAITS = 2'd1,
    BUDGET_OVER  = 2'd2
  } budget_outcome_e;

  typedef enum logic [1:0] {
    WINDOW_RST      = 2'd0,
    WINDOW_FUNC_RST = 2'd1,
    WINDOW_BURST    = 2'd2
  } window_event_e;

  typedef enum logic [3:0] {
    WINDOW_REQ     = 4'd0,
    WINDOW_PREDICT = 4'd1,
    WINDOW_ELEM0   = 4'd2,
    WINDOW_ELEM1   = 4'd3,
    WINDOW_ELEM2   = 4'd4,
    WINDOW_ELEM3   = 4'd5,
    WINDOW_ELEM4   = 4'd6,
    WINDOW_RESTORE = 4'd7,
    WINDOW_NONE    = 4'd8
  } window_phase_e;
endpackage
