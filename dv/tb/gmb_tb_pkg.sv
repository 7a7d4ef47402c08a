package gmb_tb_pkg;

  import gmb_pkg::*;

  localparam int unsigned FAULT_SLOTS = 16;
  localparam int unsigned FAULT_IDX_W = 4;
  localparam int unsigned FAULT_KIND_W = 4;

  typedef enum logic [FAULT_KIND_W-1:0] {
    FAULT_NONE       = 4'd0,
    FAULT_STUCK      = 4'd1,
    FAULT_TRANS_UP   = 4'd2,
    FAULT_TRANS_DOWN = 4'd3,
    FAULT_CFIN_RISE  = 4'd4,
    FAULT_CFIN_FALL  = 4'd5,
    FAULT_CFID_RISE  = 4'd6,
    FAULT_CFID_FALL  = 4'd7,
    FAULT_AD_ALIAS   = 4'd8,
    FAULT_AD_MULTI   = 4'd9,
    FAULT_READ_DESTR = 4'd10,
    FAULT_RETENTION  = 4'd11,
    FAULT_PORT_READ  = 4'd12,
    FAULT_PORT_WRITE = 4'd13
  } gmb_fault_kind_e;

  typedef struct packed {
    gmb_fault_kind_e kind;
    logic [ADDR_W-1:0] addr_a;
    logic [BIT_IDX_W-1:0] bit_a;
    logic [ADDR_W-1:0] addr_v;
    logic [BIT_IDX_W-1:0] bit_v;
    logic value;
    logic [31:0] cycles;
  } gmb_fault_t;

endpackage
