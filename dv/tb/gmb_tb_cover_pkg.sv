package gmb_tb_cover_pkg;
  import gmb_pkg::*;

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

  // what a concurrent read meets across an element boundary of its lane
  typedef enum logic [1:0] {
    BOUNDARY_ELEMENT   = 2'd0,
    BOUNDARY_DIRECTION = 2'd1,
    BOUNDARY_PASS      = 2'd2
  } boundary_e;

  typedef enum logic {
    CREAD_FIRST = 1'b0,
    CREAD_LAST  = 1'b1
  } cread_side_e;

  typedef enum logic {
    WINDOW_DONE     = 1'b0,
    WINDOW_RESTORED = 1'b1
  } window_end_e;

  // Written by the monitors bound into the design, one entry per instance, and sampled by the
  // cover groups of gmb_tb_cover_top. A cover group instantiated more than once records the
  // counts of one instance only in Verilator 5.052, so every cover group has a single instance.
  logic [MACRO_MAX-1:0] lane_run = '0;
  logic [MACRO_MAX-1:0] lane_down = '0;
  logic [MACRO_MAX-1:0] lane_boundary = '0;
  logic [MACRO_MAX-1:0] lane_pause = '0;
  logic [MACRO_MAX-1:0] lane_last = '0;
  logic [MACRO_MAX-1:0] func_held = '0;
  collar_mode_e collar_mode[MACRO_MAX] = '{default: COLLAR_FUNC};
  logic log_stop = 1'b0;
  window_phase_e window_phase[CTRL_MAX] = '{default: WINDOW_NONE};
  logic [CTRL_MAX-1:0] window_rst_n = '1;
  logic [CTRL_MAX-1:0] window_func_rst_n = '1;
  logic [CTRL_MAX-1:0][MACRO_IDX_W-1:0] window_macro = '0;
  logic [CTRL_MAX-1:0] window_done = '0;
  logic [CTRL_MAX-1:0] window_restored = '0;
  logic [MACRO_MAX-1:0] cread_first = '0;
  logic [MACRO_MAX-1:0] cread_last = '0;
  boundary_e cread_first_boundary[MACRO_MAX] = '{default: BOUNDARY_ELEMENT};
  boundary_e cread_last_boundary[MACRO_MAX] = '{default: BOUNDARY_ELEMENT};
  logic [MACRO_MAX-1:0] lane_hold = '0;
  logic [MACRO_MAX-1:0] lane_hold_cread_elem = '0;
  logic [MACRO_MAX-1:0] lane_hold_cread_op = '0;
  logic [CTRL_MAX-1:0] log_write = '0;
  logic [CTRL_MAX-1:0] log_concurrent = '0;
  logic [CTRL_MAX-1:0][MACRO_IDX_W-1:0] log_macro = '0;
endpackage
