module gmb_apb
  import gmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [REG_ADDR_W-1:0] paddr,
    input logic [REG_DATA_W-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic pready,
    output logic [REG_DATA_W-1:0] prdata,
    output logic pslverr,

    output logic apb_regs_valid,
    input logic regs_apb_ready,
    output logic apb_regs_write,
    output logic [REG_ADDR_W-1:0] apb_regs_addr,
    output logic [REG_DATA_W-1:0] apb_regs_wdata,
    output logic apb_regs_strb_bad,
    input logic regs_apb_rsp_valid,
    input logic regs_apb_rsp_error,
    input logic [REG_DATA_W-1:0] regs_apb_rsp_rdata
);

endmodule
