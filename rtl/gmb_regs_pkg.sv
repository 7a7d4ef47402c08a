package gmb_regs_pkg;

  import gmb_pkg::*;

  // release number in VERSION
  localparam int unsigned VERSION_MAJOR = 1;
  localparam int unsigned VERSION_MINOR = 1;

  // ERR bits
  localparam int unsigned ERR_W = 7;
  localparam int unsigned ERR_UNMAPPED = 0;
  localparam int unsigned ERR_READ_ONLY = 1;
  localparam int unsigned ERR_PROG_LOCKED = 2;
  localparam int unsigned ERR_RUN_ACTIVE = 3;
  localparam int unsigned ERR_LOG_EMPTY = 4;
  localparam int unsigned ERR_BAD_VALUE = 5;
  localparam int unsigned ERR_FUSE_BUSY = 6;

  // a request as the accept stage passes it to each register area
  typedef struct packed {
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
    logic log_pop;
    logic [CTRL_IDX_W-1:0] log_ctrl;
    logic strb_bad;
  } gmb_regs_req_t;

  // read words of REPAIR_STATUS and ECC_EVENT
  localparam int unsigned REPAIR_STATUS_SPARE_COLS_LSB = 14;
  localparam int unsigned REPAIR_STATUS_PAD_W = REG_DATA_W - REPAIR_STATUS_SPARE_COLS_LSB - SPARE_CNT_W;
  localparam int unsigned ECC_EVENT_SYNDROME_LSB = 16;
  localparam int unsigned ECC_EVENT_PAD_LO_W = ECC_EVENT_SYNDROME_LSB - MACRO_IDX_W - $bits(
      gmb_ecc_class_e
  ) - 2;
  localparam int unsigned ECC_EVENT_PAD_HI_W = REG_DATA_W - ECC_EVENT_SYNDROME_LSB - SYND_W;

  typedef struct packed {
    logic [REPAIR_STATUS_PAD_W-1:0] reserved;
    logic [SPARE_CNT_W-1:0] spare_cols;
    logic [SPARE_CNT_W-1:0] spare_rows;
    logic not_analysed;
    logic loaded;
    logic [SPARE_MAX-1:0] col_en;
    logic [SPARE_MAX-1:0] row_en;
    logic [SPARE_MAX-1:0] col_new;
    logic [SPARE_MAX-1:0] row_new;
    logic repairable;
    logic done;
  } gmb_repair_status_word_t;

  typedef struct packed {
    logic [ECC_EVENT_PAD_HI_W-1:0] reserved_hi;
    logic [SYND_W-1:0] syndrome;
    logic [ECC_EVENT_PAD_LO_W-1:0] reserved_lo;
    logic [MACRO_IDX_W-1:0] macro;
    gmb_ecc_class_e ecc_class;
    logic overflow;
    logic valid;
  } gmb_ecc_event_word_t;

  function automatic logic ctrl_absent(logic [CTRL_IDX_W-1:0] ctrl, int unsigned num_ctrls);
    return int'(ctrl) >= num_ctrls;
  endfunction

endpackage
