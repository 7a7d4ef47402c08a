module gmb_top_prod
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = gmb_table_full_pkg::NUM_MACROS,
    parameter int unsigned NUM_CTRLS = gmb_table_full_pkg::NUM_CTRLS,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = gmb_table_full_pkg::MACRO_CFG,
    parameter int unsigned LINK_STAGES = 1,
    parameter int unsigned LOG_DEPTH = 64,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = 16'hFFFF,
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CTRLS-1:0] func_rst_n,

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

    output logic [NUM_CTRLS-1:0] ctrl_done,
    output logic [NUM_CTRLS-1:0] ctrl_pass,

    input logic [NUM_MACROS-1:0] func_ce,
    input logic [NUM_MACROS-1:0] func_we,
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] func_addr,
    input logic [NUM_MACROS-1:0][DATA_W-1:0] func_wdata,
    input logic [NUM_MACROS-1:0][DATA_W-1:0] func_mask,
    input logic [NUM_MACROS-1:0] func_re,
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] func_raddr,
    output logic [NUM_MACROS-1:0][DATA_W-1:0] func_rdata,
    output logic [NUM_MACROS-1:0] func_stall,
    output logic [NUM_MACROS-1:0] func_ecc_corrected,
    output logic [NUM_MACROS-1:0] func_ecc_uncorrectable,

    output logic [NUM_MACROS-1:0] mem_ce,
    output logic [NUM_MACROS-1:0] mem_we,
    output logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_addr,
    output logic [NUM_MACROS-1:0][DATA_W-1:0] mem_wdata,
    output logic [NUM_MACROS-1:0][DATA_W-1:0] mem_mask,
    output logic [NUM_MACROS-1:0] mem_re,
    output logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_raddr,
    input logic [NUM_MACROS-1:0][DATA_W-1:0] mem_rdata,
    output logic [NUM_MACROS-1:0][SPARE_MAX-1:0] mem_spare_row_en,
    output logic [NUM_MACROS-1:0][SPARE_MAX-1:0][ROW_W-1:0] mem_spare_row_addr,
    output logic [NUM_MACROS-1:0][SPARE_MAX-1:0] mem_spare_col_en,
    output logic [NUM_MACROS-1:0][SPARE_MAX-1:0][BIT_IDX_W-1:0] mem_spare_col_addr
);

  logic [NUM_CTRLS-1:0] unused_safety_error;
  logic [NUM_MACROS-1:0] unused_win_req;
  logic unused_pready;
  logic [REG_DATA_W-1:0] unused_prdata;
  logic unused_pslverr;

  gmb_core #(
      .NUM_MACROS(NUM_MACROS),
      .NUM_CTRLS(NUM_CTRLS),
      .MACRO_CFG(MACRO_CFG),
      .LINK_STAGES(LINK_STAGES),
      .LOG_DEPTH(LOG_DEPTH),
      .BUDGET_RESET(BUDGET_RESET),
      .IDCODE(IDCODE),
      .SAFETY(1'b0)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .psel('0),
      .penable('0),
      .pwrite('0),
      .paddr('0),
      .pwdata('0),
      .pstrb('0),
      .pprot('0),
      .pready(unused_pready),
      .prdata(unused_prdata),
      .pslverr(unused_pslverr),
      .fuse_rd_req(fuse_rd_req),
      .fuse_rd_addr(fuse_rd_addr),
      .fuse_rd_ack(fuse_rd_ack),
      .fuse_rd_data(fuse_rd_data),
      .fuse_pgm_req(fuse_pgm_req),
      .fuse_pgm_addr(fuse_pgm_addr),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_pgm_ack(fuse_pgm_ack),
      .ctrl_done(ctrl_done),
      .ctrl_pass(ctrl_pass),
      .safety_error(unused_safety_error),
      .func_ce(func_ce),
      .func_we(func_we),
      .func_addr(func_addr),
      .func_wdata(func_wdata),
      .func_mask(func_mask),
      .func_re(func_re),
      .func_raddr(func_raddr),
      .func_rdata(func_rdata),
      .func_stall(func_stall),
      .func_ecc_corrected(func_ecc_corrected),
      .func_ecc_uncorrectable(func_ecc_uncorrectable),
      .win_req(unused_win_req),
      .win_gnt('0),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_wdata(mem_wdata),
      .mem_mask(mem_mask),
      .mem_re(mem_re),
      .mem_raddr(mem_raddr),
      .mem_rdata(mem_rdata),
      .mem_spare_row_en(mem_spare_row_en),
      .mem_spare_row_addr(mem_spare_row_addr),
      .mem_spare_col_en(mem_spare_col_en),
      .mem_spare_col_addr(mem_spare_col_addr)
  );

endmodule
