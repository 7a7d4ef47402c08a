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

  // a test write of an ecc entry by the raw bits that its injection inverts
  typedef enum logic [2:0] {
    INJECT_NONE        = 3'd0,
    INJECT1_DATA       = 3'd1,
    INJECT1_CHECK      = 3'd2,
    INJECT2_DATA       = 3'd3,
    INJECT2_DATA_CHECK = 3'd4,
    INJECT2_CHECK      = 3'd5,
    INJECT2_WRAP       = 3'd6
  } inject_kind_e;

  // a log entry of an ecc entry by the mode of its run, its class and info
  typedef enum logic [3:0] {
    ENTRY_RAW                   = 4'd0,
    ENTRY_THROUGH_NONE          = 4'd1,
    ENTRY_THROUGH_CORRECTED     = 4'd2,
    ENTRY_THROUGH_INFO          = 4'd3,
    ENTRY_THROUGH_UNCORRECTABLE = 4'd4,
    ENTRY_INJECT1_NONE          = 4'd5,
    ENTRY_INJECT1_CORRECTED     = 4'd6,
    ENTRY_INJECT1_UNCORRECTABLE = 4'd7,
    ENTRY_INJECT2_NONE          = 4'd8,
    ENTRY_INJECT2_CORRECTED     = 4'd9,
    ENTRY_OTHER                 = 4'd10
  } entry_kind_e;

  // functional events of one controller that reach its error record in one cycle
  typedef enum logic [2:0] {
    EVENTS_NONE              = 3'd0,
    EVENTS_ONE               = 3'd1,
    EVENTS_TWO_CORRECTED     = 3'd2,
    EVENTS_TWO_UNCORRECTABLE = 3'd3,
    EVENTS_BOTH_CLASSES      = 3'd4
  } event_mix_e;

  typedef enum logic [1:0] {
    RECORD_EMPTY    = 2'd0,
    RECORD_HOLDING  = 2'd1,
    RECORD_CLEARING = 2'd2
  } record_state_e;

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
  logic [CTRL_MAX-1:0] log_info = '0;
  gmb_ecc_class_e log_class[CTRL_MAX] = '{default: CLASS_NONE};
  gmb_ecc_mode_e ecc_mode[MACRO_MAX] = '{default: ECC_RAW};
  inject_kind_e ecc_inject[MACRO_MAX] = '{default: INJECT_NONE};
  event_mix_e record_events[CTRL_MAX] = '{default: EVENTS_NONE};
  record_state_e record_state[CTRL_MAX] = '{default: RECORD_EMPTY};
  logic [CTRL_MAX-1:0] record_overflow_rise = '0;
  record_state_e record_overflow_cause[CTRL_MAX] = '{default: RECORD_EMPTY};
  logic [CTRL_MAX-1:0] record_corrected_full = '0;
  logic [CTRL_MAX-1:0] record_uncorrectable_full = '0;
endpackage
