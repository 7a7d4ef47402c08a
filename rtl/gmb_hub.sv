module gmb_hub
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1,
    parameter int unsigned LOG_DEPTH = 64,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = 16'hFFFF,
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic [CTRL_NUM-1:0] func_rst_n,
    output logic hub_rst_n,
    output logic [CTRL_NUM-1:0] hub_func_rst_n,

    input  logic tck,
    input  logic tms,
    input  logic tdi,
    input  logic trst_n,
    output logic tdo,
    output logic tdo_en,

    output logic fuse_rd_req,
    output logic [FUSE_ADDR_W-1:0] fuse_rd_addr,
    input logic fuse_rd_ack,
    input logic [FUSE_DATA_W-1:0] fuse_rd_data,
    output logic fuse_pgm_req,
    output logic [FUSE_ADDR_W-1:0] fuse_pgm_addr,
    output logic [FUSE_BIT_W-1:0] fuse_pgm_bit,
    input logic fuse_pgm_ack,

    output logic [CTRL_NUM-1:0] ctrl_done,
    output logic [CTRL_NUM-1:0] ctrl_pass,

    output gmb_link_down_t [NUM_MACROS-1:0] hub_wrap_link,
    input gmb_link_up_t [NUM_MACROS-1:0] wrap_hub_link
);

endmodule
