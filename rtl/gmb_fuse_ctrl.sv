module gmb_fuse_ctrl
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1
) (
    input logic clk,
    input logic rst_n,

    input  gmb_fuse_cmd_e    access_fuse_cmd,
    output gmb_fuse_status_t fuse_access_status,

    output logic fuse_rd_req,
    output logic [FUSE_ADDR_W-1:0] fuse_rd_addr,
    input logic fuse_rd_ack,
    input logic [FUSE_DATA_W-1:0] fuse_rd_data,
    output logic fuse_pgm_req,
    output logic [FUSE_ADDR_W-1:0] fuse_pgm_addr,
    output logic [FUSE_BIT_W-1:0] fuse_pgm_bit,
    input logic fuse_pgm_ack,

    output logic [NUM_MACROS-1:0] fuse_wrap_shift,
    output logic [NUM_MACROS-1:0] fuse_wrap_capture,
    output logic [NUM_MACROS-1:0] fuse_wrap_update,
    output logic [NUM_MACROS-1:0] fuse_wrap_update_all,
    output logic [NUM_MACROS-1:0] fuse_wrap_si,
    input gmb_link_up_t [NUM_MACROS-1:0] wrap_fuse_link
);

  assign fuse_access_status = '0;
  assign fuse_rd_req = 1'b0;
  assign fuse_rd_addr = '0;
  assign fuse_pgm_req = 1'b0;
  assign fuse_pgm_addr = '0;
  assign fuse_pgm_bit = '0;
  assign fuse_wrap_shift = '0;
  assign fuse_wrap_capture = '0;
  assign fuse_wrap_update = '0;
  assign fuse_wrap_update_all = '0;
  assign fuse_wrap_si = '0;

endmodule
