package gmb_pkg;

  // system sizes
  localparam int unsigned CTRL_MAX = 8;
  localparam int unsigned CTRL_IDX_W = 3;
  localparam int unsigned LANES_PER_CTRL = 16;
  localparam int unsigned LANE_IDX_W = 4;
  localparam int unsigned MACRO_MAX = 128;
  localparam int unsigned MACRO_IDX_W = 7;

  // macro geometry
  localparam int unsigned ADDR_W = 14;
  localparam int unsigned DATA_W = 144;
  localparam int unsigned ROW_W = 14;
  localparam int unsigned COL_W = 3;
  localparam int unsigned COL_MUX_LOG2_W = 2;
  localparam int unsigned BIT_IDX_W = 8;
  localparam int unsigned DEPTH_W = 15;
  localparam int unsigned WIDTH_W = 8;
  localparam int unsigned SPARE_MAX = 2;
  localparam int unsigned SPARE_CNT_W = 2;
  localparam int unsigned RL_W = 2;
  localparam int unsigned PORTS_W = 2;

  // ecc entries: D data bits and C check bits in a raw word of W = D + C bits
  localparam int unsigned ECC_DATA_MIN = 8;
  localparam int unsigned ECC_DATA_MAX = 135;
  localparam int unsigned ECC_CHECK_MAX = 9;
  localparam int unsigned SYND_W = ECC_CHECK_MAX;

  // scrambling
  localparam int unsigned SCR_ROW_BITS_MAX = 8;
  localparam int unsigned SCR_ROW_SEL_W = 3;
  localparam int unsigned SCR_ROW_BITS_W = 4;
  localparam int unsigned SCR_COL_SEL_W = 2;

  // power scheduling
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned BUDGET_W = 16;
  localparam int unsigned RANK_W = 7;

  // programs
  localparam int unsigned PROG_ELEMS = 8;
  localparam int unsigned PROG_OPS = 6;
  localparam int unsigned ELEM_IDX_W = 3;
  localparam int unsigned ELEM_CNT_W = 4;
  localparam int unsigned OP_IDX_W = 3;
  localparam int unsigned OP_CNT_W = 3;
  localparam int unsigned ELEM_ARG_W = 24;
  localparam int unsigned WALK_W = 8;
  localparam int unsigned PROG_WORD_W = 32;
  // concurrent-read fields of operation k sit at arg bits 2k+13:2k+12 (word bits 2k+21:2k+20)
  localparam int unsigned CREAD_LSB = 12;
  localparam int unsigned PROG_IDX_W = 4;

  // run timing, in run cycles
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned STAMP_LOW_W = 4;
  localparam int unsigned LANE_ISSUE_LAT = 2;
  localparam int unsigned COMPARE_LAT = 5;
  localparam int unsigned FAIL_CREDITS = 2;

  // registers and link words
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned LOAD_IDX_W = 4;
  localparam int unsigned LOAD_DATA_W = 32;
  localparam int unsigned LOG_LEVEL_W = 8;
  localparam logic [LOAD_IDX_W-1:0] LOAD_IDX_SETTINGS = 4'd8;
  localparam logic [LOAD_IDX_W-1:0] LOAD_IDX_RANGE = 4'd9;

  // fuse port and image
  localparam int unsigned FUSE_ADDR_W = 8;
  localparam int unsigned FUSE_DATA_W = 32;
  localparam int unsigned FUSE_BIT_W = 5;
  localparam int unsigned FUSE_WORDS = 256;
  localparam logic [FUSE_DATA_W-1:0] FUSE_MARKER = 32'h474D_4655;
  localparam int unsigned FUSE_COUNT_W = 8;

  // online test
  localparam int unsigned WINDOW_MAX = 64;
  localparam int unsigned WINDOW_W = 7;
  localparam int unsigned WIN_POS_W = 15;
  localparam int unsigned ONLINE_INTERVAL_W = 24;
  localparam int unsigned ONLINE_TIMEOUT_W = 16;
  localparam int unsigned ONLINE_COUNT_W = 16;

  // reset values and identification
  localparam logic [REG_DATA_W-1:0] REG_ID_VALUE = 32'h474D_4231;
  localparam logic [31:0] IDCODE_DEFAULT = 32'h1B15_0001;

  typedef enum logic [1:0] {
    DIR_UP     = 2'd0,
    DIR_DOWN   = 2'd1,
    DIR_EITHER = 2'd2,
    DIR_PAUSE  = 2'd3
  } gmb_dir_e;

  typedef enum logic [2:0] {
    BG_SOLID      = 3'd0,
    BG_CHECKER    = 3'd1,
    BG_ROW_STRIPE = 3'd2,
    BG_COL_STRIPE = 3'd3,
    BG_WALK1      = 3'd4,
    BG_WALK0      = 3'd5
  } gmb_bg_e;

  // how a run tests an ecc entry; entries without ecc ignore it
  typedef enum logic [1:0] {
    ECC_RAW     = 2'd0,
    ECC_THROUGH = 2'd1,
    ECC_INJECT1 = 2'd2,
    ECC_INJECT2 = 2'd3
  } gmb_ecc_mode_e;

  typedef enum logic [1:0] {
    CLASS_NONE          = 2'd0,
    CLASS_CORRECTED     = 2'd1,
    CLASS_UNCORRECTABLE = 2'd2
  } gmb_ecc_class_e;

  typedef enum logic [1:0] {
    ALGO_MARCH_CM    = 2'd0,
    ALGO_MARCH_X     = 2'd1,
    ALGO_PROG        = 2'd2,
    ALGO_MARCH_CM_2P = 2'd3
  } gmb_algo_e;

  // one March operation: read or write of the background or its complement
  typedef struct packed {
    logic write;
    logic invert;
  } gmb_op_t;

  // concurrent read that a write operation carries on a two-port macro
  typedef struct packed {
    logic enable;
    logic invert;
  } gmb_cread_t;

  // program element word; ops[0] is the first operation in arg[1:0], its concurrent read in
  // arg[13:12], and a pause element keeps its run-cycle count in arg
  typedef struct packed {
    logic [ELEM_ARG_W-1:0] arg;
    logic [OP_CNT_W-1:0] op_count;
    logic [2:0] reserved;
    gmb_dir_e dir;
  } gmb_elem_t;

  typedef struct packed {
    logic [ELEM_CNT_W-1:0] elem_count;
    gmb_elem_t [PROG_ELEMS-1:0] elems;
  } gmb_prog_t;

  typedef struct packed {
    gmb_ecc_mode_e ecc;
    logic [ROW_W-1:0] row_last;
    logic [ROW_W-1:0] row_first;
    logic [WALK_W-1:0] walk_passes;
    logic either_down;
    logic col_fast;
    gmb_bg_e bg;
  } gmb_settings_t;

  // settings and range words of the program load
  localparam int unsigned LOAD_ECC_LSB = 14;
  localparam int unsigned LOAD_WALK_LSB = 16;
  localparam int unsigned LOAD_ROW_LAST_LSB = 16;
  localparam int unsigned LOAD_SETTINGS_PAD_LO_W = LOAD_ECC_LSB - ELEM_CNT_W - $bits(gmb_bg_e) - 2;
  localparam int unsigned LOAD_SETTINGS_PAD_HI_W = LOAD_DATA_W - LOAD_WALK_LSB - WALK_W;
  localparam int unsigned LOAD_RANGE_PAD_LO_W = LOAD_ROW_LAST_LSB - ROW_W;
  localparam int unsigned LOAD_RANGE_PAD_HI_W = LOAD_DATA_W - LOAD_ROW_LAST_LSB - ROW_W;

  typedef struct packed {
    logic [LOAD_SETTINGS_PAD_HI_W-1:0] reserved_hi;
    logic [WALK_W-1:0] walk_passes;
    gmb_ecc_mode_e ecc;
    logic [LOAD_SETTINGS_PAD_LO_W-1:0] reserved_lo;
    logic either_down;
    logic col_fast;
    gmb_bg_e bg;
    logic [ELEM_CNT_W-1:0] elem_count;
  } gmb_load_settings_t;

  typedef struct packed {
    logic [LOAD_RANGE_PAD_HI_W-1:0] reserved_hi;
    logic [ROW_W-1:0] row_last;
    logic [LOAD_RANGE_PAD_LO_W-1:0] reserved_lo;
    logic [ROW_W-1:0] row_first;
  } gmb_load_range_t;

  typedef struct packed {
    logic [SCR_ROW_BITS_W-1:0] row_bits;
    logic [SCR_ROW_BITS_MAX-1:0][SCR_ROW_SEL_W-1:0] row_sel;
    logic [SCR_ROW_BITS_MAX-1:0] row_inv;
    logic [COL_W-1:0][SCR_COL_SEL_W-1:0] col_sel;
    logic [COL_W-1:0] col_inv;
  } gmb_scramble_t;

  typedef struct packed {
    logic [CTRL_IDX_W-1:0] ctrl;
    logic [DEPTH_W-1:0] depth;
    logic [WIDTH_W-1:0] width;
    logic [WIDTH_W-1:0] data_width;
    logic [COL_MUX_LOG2_W-1:0] col_mux_log2;
    logic [SPARE_CNT_W-1:0] spare_rows;
    logic [SPARE_CNT_W-1:0] spare_cols;
    logic [RL_W-1:0] read_latency;
    logic [PORTS_W-1:0] ports;
    logic [WEIGHT_W-1:0] weight;
    logic [WEIGHT_W-1:0] weight_concurrent;
    logic powerup;
    logic [RANK_W-1:0] rank;
    gmb_scramble_t scramble;
  } gmb_macro_cfg_t;

  // fail record as the lane pushes it; info marks a through-mode read that the code
  // corrected to the expected data, which is logged but is no fail
  typedef struct packed {
    logic info;
    gmb_ecc_class_e ecc_class;
    logic [SYND_W-1:0] syndrome;
    logic concurrent;
    logic [STAMP_W-1:0] stamp;
    logic [ADDR_W-1:0] addr;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [ELEM_IDX_W-1:0] elem;
    logic [OP_IDX_W-1:0] op;
    gmb_bg_e bg;
    logic [WALK_W-1:0] walk;
    logic [DATA_W-1:0] fail_bits;
  } gmb_fail_t;

  typedef struct packed {
    logic [MACRO_IDX_W-1:0] macro;
    gmb_fail_t fail;
  } gmb_log_t;

  // operation leaving the issue stage, and the tag that follows it to the compare; cread
  // marks a write that carries a concurrent read of the next position of the order
  typedef struct packed {
    logic valid;
    logic write;
    logic invert;
    logic [ELEM_IDX_W-1:0] elem;
    logic [OP_IDX_W-1:0] op;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [ADDR_W-1:0] addr;
    gmb_bg_e bg;
    logic [WALK_W-1:0] walk;
    logic cread;
    logic cread_invert;
    logic [ROW_W-1:0] next_row;
    logic [COL_W-1:0] next_col;
    logic [ADDR_W-1:0] next_addr;
  } gmb_issue_t;

  // memory port request, used on the functional side, the test port and the window bus
  typedef struct packed {
    logic ce;
    logic we;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] wdata;
    logic [DATA_W-1:0] mask;
  } gmb_mem_req_t;

  typedef struct packed {
    logic [SPARE_MAX-1:0] row_en;
    logic [SPARE_MAX-1:0][ROW_W-1:0] row_addr;
    logic [SPARE_MAX-1:0] col_en;
    logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] col_addr;
  } gmb_repair_t;

  // analyzer result of the last run that selected the macro; alloc holds the spares in
  // use at run start and the new ones
  typedef struct packed {
    logic done;
    logic not_analysed;
    logic repairable;
    logic [SPARE_MAX-1:0] row_new;
    logic [SPARE_MAX-1:0] col_new;
    gmb_repair_t alloc;
  } gmb_bira_t;

  // functional read of an ecc entry that the code found in error, as the collar reports it
  typedef struct packed {
    logic valid;
    logic uncorrectable;
    logic [ADDR_W-1:0] addr;
    logic [SYND_W-1:0] syndrome;
  } gmb_ecc_event_t;

  // functional error record of one controller
  localparam int unsigned ECC_COUNT_W = 16;

  typedef struct packed {
    logic [ECC_COUNT_W-1:0] corrected;
    logic [ECC_COUNT_W-1:0] uncorrectable;
    logic valid;
    logic overflow;
    gmb_ecc_class_e ecc_class;
    logic [MACRO_IDX_W-1:0] macro;
    logic [ADDR_W-1:0] addr;
    logic [SYND_W-1:0] syndrome;
  } gmb_ecc_record_t;

  // hub to wrapper link word
  typedef struct packed {
    logic run_clear;
    logic run_en;
    logic lane_start;
    logic run_abort;
    logic load_valid;
    logic [LOAD_IDX_W-1:0] load_index;
    logic [LOAD_DATA_W-1:0] load_data;
    logic fail_credit;
    logic pool_grant;
    logic pool_wait;
    logic repair_shift;
    logic repair_capture;
    logic repair_update;
    logic repair_update_all;
    logic repair_si;
    logic powerup_release;
  } gmb_link_down_t;

  // run controls of one unit of a wrapper, a copy from the wrapper's down stage
  typedef struct packed {
    logic run_en;
    logic run_clear;
    logic run_abort;
  } gmb_run_ctl_t;

  // wrapper to hub link word
  typedef struct packed {
    logic fail_valid;
    gmb_fail_t fail;
    logic [STAMP_W-1:0] mark;
    logic mark_inf;
    logic fifo_low;
    logic lane_busy;
    logic pool_want;
    logic pool_release;
    logic lane_finish;
    logic [STAMP_LOW_W-1:0] finish_low;
    logic lane_fail;
    logic repair_loaded;
    logic repair_so;
    logic func_hold;
    gmb_ecc_event_t ecc_event;
    gmb_bira_t bira;
  } gmb_link_up_t;

  // online window bus, hub to wrapper and back
  typedef struct packed {
    logic open;
    logic ce;
    logic we;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] wdata;
  } gmb_win_down_t;

  typedef struct packed {logic [DATA_W-1:0] rdata;} gmb_win_up_t;

  // fuse controller commands and status
  typedef enum logic [2:0] {
    FUSE_CMD_NONE    = 3'd0,
    FUSE_CMD_LOAD    = 3'd1,
    FUSE_CMD_SOFT    = 3'd2,
    FUSE_CMD_PROGRAM = 3'd3,
    FUSE_CMD_VERIFY  = 3'd4
  } gmb_fuse_cmd_e;

  typedef struct packed {
    logic busy;
    logic loaded;
    logic marker;
    logic parity_err;
    logic conflict;
    logic verify_err;
    logic [FUSE_COUNT_W-1:0] programmed;
    logic [FUSE_COUNT_W-1:0] conflicts;
    logic [FUSE_COUNT_W-1:0] mismatches;
    logic [FUSE_COUNT_W-1:0] parity_errors;
  } gmb_fuse_status_t;

  // repair view of one macro for the registers
  typedef struct packed {
    logic loaded;
    logic [SPARE_CNT_W-1:0] spare_rows;
    logic [SPARE_CNT_W-1:0] spare_cols;
    gmb_bira_t bira;
  } gmb_repair_view_t;

  // safety build: online settings, fault records and status
  typedef struct packed {
    logic [CTRL_MAX-1:0] enable;
    logic [WINDOW_W-1:0] words;
    logic [ONLINE_INTERVAL_W-1:0] interval;
    logic [ONLINE_TIMEOUT_W-1:0] timeout;
    logic [MACRO_MAX-1:0] macro_en;
  } gmb_online_cfg_t;

  typedef enum logic [1:0] {
    CAUSE_NONE    = 2'd0,
    CAUSE_POWERUP = 2'd1,
    CAUSE_ONLINE  = 2'd2,
    CAUSE_ECC     = 2'd3
  } gmb_fault_cause_e;

  // where is the logical address of the first failing read (power-up) or the first
  // position of the window (online)
  typedef struct packed {
    logic valid;
    gmb_fault_cause_e cause;
    logic [MACRO_IDX_W-1:0] macro;
    logic [ELEM_IDX_W-1:0] elem;
    logic [WIN_POS_W-1:0] where;
  } gmb_fault_rec_t;

  typedef struct packed {
    logic [ONLINE_COUNT_W-1:0] windows;
    logic [ONLINE_COUNT_W-1:0] timeouts;
    logic req;
    logic open;
    logic restore;
    logic [MACRO_IDX_W-1:0] macro;
  } gmb_online_status_t;

  typedef struct packed {
    logic [CTRL_MAX-1:0] safety_error;
    logic [CTRL_MAX-1:0] powerup_done;
    logic [CTRL_MAX-1:0] powerup_pass;
    logic powerup_active;
  } gmb_safety_status_t;

  // register block to run control
  typedef struct packed {
    logic start;
    logic run_abort;
    gmb_algo_e algo;
    gmb_settings_t settings;
    logic [MACRO_MAX-1:0] sel;
    logic [BUDGET_W-1:0] budget;
  } gmb_run_cmd_t;

  typedef struct packed {
    logic active;
    logic stopped;
    logic aborted;
    logic [STAMP_W-1:0] cycles;
    logic [CTRL_MAX-1:0] ctrl_busy;
    logic [CTRL_MAX-1:0] ctrl_done;
    logic [CTRL_MAX-1:0] ctrl_pass;
    logic [MACRO_MAX-1:0] macro_done;
    logic [MACRO_MAX-1:0] macro_fail;
  } gmb_run_status_t;

  typedef struct packed {
    logic valid;
    logic [CTRL_IDX_W-1:0] ctrl;
    logic [PROG_IDX_W-1:0] index;
    logic [PROG_WORD_W-1:0] data;
  } gmb_prog_wr_t;

  typedef struct packed {
    logic valid;
    logic [LOG_LEVEL_W-1:0] level;
    gmb_log_t entry;
  } gmb_log_head_t;

  // bridge and register access status
  typedef enum logic [1:0] {
    ACC_READY   = 2'd0,
    ACC_BUSY    = 2'd1,
    ACC_ERROR   = 2'd2,
    ACC_ABORTED = 2'd3
  } gmb_acc_status_e;

  // TAP instructions
  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_REG_ACCESS = 4'h2;
  localparam logic [IR_W-1:0] IR_STATUS = 4'h3;
  localparam logic [IR_W-1:0] IR_LOG = 4'h4;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'hF;

  // register map, byte addresses
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_RUN_CTRL = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_RUN_CFG = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_RUN_RANGE = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_BUDGET = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_RUN_SEL0 = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_RUN_STATUS = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_RUN_CYCLES = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_ERR = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_MACRO_DONE0 = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_MACRO_FAIL0 = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_PROG_SEL = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_PROG_DATA = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_SEL = 12'h070;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_STATUS = 12'h074;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_POP = 12'h078;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_HEAD0 = 12'h080;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL_STATUS0 = 12'h0A0;
  localparam logic [REG_ADDR_W-1:0] REG_REPAIR_SEL = 12'h0C0;
  localparam logic [REG_ADDR_W-1:0] REG_REPAIR_STATUS = 12'h0C4;
  localparam logic [REG_ADDR_W-1:0] REG_REPAIR_ROWS = 12'h0C8;
  localparam logic [REG_ADDR_W-1:0] REG_REPAIR_COLS = 12'h0CC;
  localparam logic [REG_ADDR_W-1:0] REG_UNREPAIRABLE0 = 12'h0D0;
  localparam logic [REG_ADDR_W-1:0] REG_FUSE_CMD = 12'h0E0;
  localparam logic [REG_ADDR_W-1:0] REG_FUSE_STATUS = 12'h0E4;
  localparam logic [REG_ADDR_W-1:0] REG_FUSE_COUNT = 12'h0E8;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_SEL = 12'h180;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_CLEAR = 12'h184;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_COUNT = 12'h188;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_EVENT = 12'h18C;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_ADDR = 12'h190;

  // safety build only
  localparam logic [REG_ADDR_W-1:0] REG_SAFETY_STATUS = 12'h100;
  localparam logic [REG_ADDR_W-1:0] REG_SAFETY_CLEAR = 12'h104;
  localparam logic [REG_ADDR_W-1:0] REG_FAULT_SEL = 12'h108;
  localparam logic [REG_ADDR_W-1:0] REG_FAULT_INFO = 12'h10C;
  localparam logic [REG_ADDR_W-1:0] REG_FAULT_WHERE = 12'h110;
  localparam logic [REG_ADDR_W-1:0] REG_ONLINE_CTRL = 12'h120;
  localparam logic [REG_ADDR_W-1:0] REG_ONLINE_WORDS = 12'h124;
  localparam logic [REG_ADDR_W-1:0] REG_ONLINE_INTERVAL = 12'h128;
  localparam logic [REG_ADDR_W-1:0] REG_ONLINE_TIMEOUT = 12'h12C;
  localparam logic [REG_ADDR_W-1:0] REG_ONLINE_MACRO0 = 12'h130;
  localparam logic [REG_ADDR_W-1:0] REG_ONLINE_SEL = 12'h140;
  localparam logic [REG_ADDR_W-1:0] REG_ONLINE_COUNT = 12'h144;
  localparam logic [REG_ADDR_W-1:0] REG_ONLINE_STATUS = 12'h148;

  localparam int unsigned MACRO_WORDS = MACRO_MAX / REG_DATA_W;
  localparam int unsigned LOG_HEAD_WORDS = 8;

  // built-in programs
  localparam gmb_elem_t ELEM_EITHER_W0 = '{
      arg: 24'h000002,
      op_count: 3'd1,
      reserved: '0,
      dir: DIR_EITHER
  };
  localparam gmb_elem_t ELEM_UP_W0 = '{
      arg: 24'h000002,
      op_count: 3'd1,
      reserved: '0,
      dir: DIR_UP
  };
  localparam gmb_elem_t ELEM_UP_R0_W1 = '{
      arg: 24'h00000C,
      op_count: 3'd2,
      reserved: '0,
      dir: DIR_UP
  };
  localparam gmb_elem_t ELEM_UP_R1_W0 = '{
      arg: 24'h000009,
      op_count: 3'd2,
      reserved: '0,
      dir: DIR_UP
  };
  localparam gmb_elem_t ELEM_DOWN_R0_W1 = '{
      arg: 24'h00000C,
      op_count: 3'd2,
      reserved: '0,
      dir: DIR_DOWN
  };
  localparam gmb_elem_t ELEM_DOWN_R1_W0 = '{
      arg: 24'h000009,
      op_count: 3'd2,
      reserved: '0,
      dir: DIR_DOWN
  };
  localparam gmb_elem_t ELEM_EITHER_R0 = '{
      arg: 24'h000000,
      op_count: 3'd1,
      reserved: '0,
      dir: DIR_EITHER
  };

  // w1:r0 and w0:r1, the write's concurrent read of the next position
  localparam gmb_elem_t ELEM_UP_R0_W1_CR0 = '{
      arg: 24'h00800C,
      op_count: 3'd2,
      reserved: '0,
      dir: DIR_UP
  };
  localparam gmb_elem_t ELEM_UP_R1_W0_CR1 = '{
      arg: 24'h00C009,
      op_count: 3'd2,
      reserved: '0,
      dir: DIR_UP
  };
  localparam gmb_elem_t ELEM_DOWN_R0_W1_CR0 = '{
      arg: 24'h00800C,
      op_count: 3'd2,
      reserved: '0,
      dir: DIR_DOWN
  };
  localparam gmb_elem_t ELEM_DOWN_R1_W0_CR1 = '{
      arg: 24'h00C009,
      op_count: 3'd2,
      reserved: '0,
      dir: DIR_DOWN
  };

  localparam gmb_prog_t PROG_MARCH_CM = '{
      elem_count: 4'd6,
      elems: '{
          gmb_elem_t'('0),
          gmb_elem_t'('0),
          ELEM_EITHER_R0,
          ELEM_DOWN_R1_W0,
          ELEM_DOWN_R0_W1,
          ELEM_UP_R1_W0,
          ELEM_UP_R0_W1,
          ELEM_EITHER_W0
      }
  };

  localparam gmb_prog_t PROG_MARCH_X = '{
      elem_count: 4'd3,
      elems: '{
          gmb_elem_t'('0),
          gmb_elem_t'('0),
          gmb_elem_t'('0),
          gmb_elem_t'('0),
          gmb_elem_t'('0),
          ELEM_UP_R1_W0,
          ELEM_UP_R0_W1,
          ELEM_UP_W0
      }
  };

  localparam gmb_prog_t PROG_MARCH_CM_2P = '{
      elem_count: 4'd6,
      elems: '{
          gmb_elem_t'('0),
          gmb_elem_t'('0),
          ELEM_EITHER_R0,
          ELEM_DOWN_R1_W0_CR1,
          ELEM_DOWN_R0_W1_CR0,
          ELEM_UP_R1_W0_CR1,
          ELEM_UP_R0_W1_CR0,
          ELEM_EITHER_W0
      }
  };

  // table lookups
  function automatic int unsigned cfg_rows(gmb_macro_cfg_t cfg);
    return 32'(cfg.depth) >> cfg.col_mux_log2;
  endfunction

  function automatic int unsigned cfg_col_mux(gmb_macro_cfg_t cfg);
    return 1 << cfg.col_mux_log2;
  endfunction

  function automatic bit cfg_two_port(gmb_macro_cfg_t cfg);
    return cfg.ports == PORTS_W'(2);
  endfunction

  // check bits of d data bits: the smallest c with 2^(c-1) - c >= d
  function automatic int unsigned ecc_check_bits(int unsigned data_bits);
    int unsigned check = 2;
    while ((1 << (check - 1)) - check < data_bits) begin
      check++;
    end
    return check;
  endfunction

  function automatic bit cfg_ecc(gmb_macro_cfg_t cfg);
    return cfg.data_width != '0;
  endfunction

  // Check-matrix column of raw bit j of an entry with d data bits. Data bit j takes the
  // j-th vector of odd weight 3 or more, by weight and then value; check bit k the unit
  // vector k.
  function automatic logic [SYND_W-1:0] ecc_column(int unsigned data_bits, int unsigned raw_bit);
    int unsigned check;
    int unsigned found;
    int unsigned count;
    check = ecc_check_bits(data_bits);
    if (raw_bit >= data_bits) begin
      return SYND_W'(1) << (raw_bit - data_bits);
    end
    found = 0;
    for (int unsigned weight = 3; weight <= check; weight += 2) begin
      // skip a whole weight by its binomial count, to keep elaboration short at 135 bits
      count = 1;
      for (int unsigned step = 0; step < weight; step++) begin
        count = count * (check - step) / (step + 1);
      end
      if (raw_bit >= found + count) begin
        found += count;
      end else begin
        for (int unsigned value = 0; value < (1 << check); value++) begin
          if ($countones(value) == weight) begin
            if (found == raw_bit) begin
              return SYND_W'(value);
            end
            found++;
          end
        end
      end
    end
    return '0;
  endfunction

  // read latency of the test path: the decode register of an ecc entry is one more cycle
  function automatic int unsigned cfg_test_latency(gmb_macro_cfg_t cfg);
    return ((cfg.read_latency == RL_W'(2)) ? 2 : 1) + (cfg_ecc(cfg) ? 1 : 0);
  endfunction

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  // clk cycles from a lane's fifo_low to its run clock enable: the link up, the link down
  // and the wrapper's down stage
  function automatic int unsigned fail_stop_latency(int unsigned link_stages);
    return 2 * link_stages + 1;
  endfunction

  // fail credits
  // the round trip counts the wrapper's down stage
  function automatic int unsigned fail_round_trip(int unsigned link_stages);
    return 2 * link_stages + 6;
  endfunction

  function automatic int unsigned fail_pool_credits(int unsigned link_stages);
    return fail_round_trip(link_stages) - FAIL_CREDITS;
  endfunction

endpackage
