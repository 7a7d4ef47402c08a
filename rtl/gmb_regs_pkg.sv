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

  function automatic logic ctrl_absent(logic [CTRL_IDX_W-1:0] ctrl, int unsigned num_ctrls);
    return int'(ctrl) >= num_ctrls;
  endfunction

endpackage
