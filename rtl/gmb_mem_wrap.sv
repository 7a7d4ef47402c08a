module gmb_mem_wrap
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned MACRO_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic func_rst_n,

    input gmb_link_down_t hub_wrap_link,
    output gmb_link_up_t wrap_hub_link,

    input logic func_ce,
    input logic func_we,
    input logic [ADDR_W-1:0] func_addr,
    input logic [DATA_W-1:0] func_wdata,
    input logic [DATA_W-1:0] func_mask,
    output logic [DATA_W-1:0] func_rdata,
    output logic func_stall,

    output logic mem_ce,
    output logic mem_we,
    output logic [ADDR_W-1:0] mem_addr,
    output logic [DATA_W-1:0] mem_wdata,
    output logic [DATA_W-1:0] mem_mask,
    input logic [DATA_W-1:0] mem_rdata,
    output gmb_repair_t mem_repair
);

endmodule
