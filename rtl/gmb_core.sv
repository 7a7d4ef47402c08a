module gmb_core
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = gmb_table_full_pkg::NUM_MACROS,
    parameter int unsigned NUM_CTRLS = gmb_table_full_pkg::NUM_CTRLS,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = gmb_table_full_pkg::MACRO_CFG,
    parameter int unsigned LINK_STAGES = 1,
    parameter int unsigned LOG_DEPTH = 64,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = gmb_table_full_pkg::BUDGET_RESET,
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT,
    parameter bit SAFETY = 1'b0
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
    output logic [NUM_CTRLS-1:0] safety_error,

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
    output logic [NUM_MACROS-1:0] win_req,
    input logic [NUM_MACROS-1:0] win_gnt,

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

  logic hub_rst_n;
  logic [NUM_CTRLS-1:0] hub_func_rst_n;
  logic [NUM_CTRLS-1:0] hub_win_rst_n;
  gmb_link_down_t [NUM_MACROS-1:0] hub_wrap_link;
  gmb_link_up_t [NUM_MACROS-1:0] wrap_hub_link;
  gmb_win_down_t [NUM_MACROS-1:0] hub_wrap_win;
  gmb_win_up_t [NUM_MACROS-1:0] wrap_hub_win;

  gmb_hub #(
      .NUM_MACROS(NUM_MACROS),
      .NUM_CTRLS(NUM_CTRLS),
      .MACRO_CFG(MACRO_CFG),
      .LINK_STAGES(LINK_STAGES),
      .LOG_DEPTH(LOG_DEPTH),
      .BUDGET_RESET(BUDGET_RESET),
      .IDCODE(IDCODE),
      .SAFETY(SAFETY)
  ) u_hub (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .hub_rst_n(hub_rst_n),
      .hub_func_rst_n(hub_func_rst_n),
      .hub_win_rst_n(hub_win_rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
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
      .safety_error(safety_error),
      .win_req(win_req),
      .win_gnt(win_gnt),
      .hub_wrap_link(hub_wrap_link),
      .wrap_hub_link(wrap_hub_link),
      .hub_wrap_win(hub_wrap_win),
      .wrap_hub_win(wrap_hub_win)
  );

  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    localparam int unsigned CTRL = int'(MACRO_CFG[macro].ctrl);

    gmb_link_down_t link_down_wrap;
    gmb_link_up_t link_up_wrap;
    gmb_win_down_t win_down_wrap;
    gmb_win_up_t win_up_wrap;
    gmb_repair_t wrap_mem_repair;

    gmb_pipe #(
        .WIDTH ($bits(gmb_link_down_t)),
        .STAGES(LINK_STAGES)
    ) u_down_pipe (
        .clk(clk),
        .rst_n(hub_rst_n),
        .pipe_in(hub_wrap_link[macro]),
        .pipe_out(link_down_wrap)
    );

    gmb_pipe #(
        .WIDTH ($bits(gmb_link_up_t)),
        .STAGES(LINK_STAGES)
    ) u_up_pipe (
        .clk(clk),
        .rst_n(hub_rst_n),
        .pipe_in(link_up_wrap),
        .pipe_out(wrap_hub_link[macro])
    );

    // the window bus keeps its state through either reset alone
    gmb_pipe #(
        .WIDTH ($bits(gmb_win_down_t)),
        .STAGES(LINK_STAGES)
    ) u_win_down_pipe (
        .clk(clk),
        .rst_n(hub_win_rst_n[CTRL]),
        .pipe_in(hub_wrap_win[macro]),
        .pipe_out(win_down_wrap)
    );

    gmb_pipe #(
        .WIDTH ($bits(gmb_win_up_t)),
        .STAGES(LINK_STAGES)
    ) u_win_up_pipe (
        .clk(clk),
        .rst_n(hub_win_rst_n[CTRL]),
        .pipe_in(win_up_wrap),
        .pipe_out(wrap_hub_win[macro])
    );

    gmb_mem_wrap #(
        .CFG(MACRO_CFG[macro]),
        .MACRO_INDEX(macro),
        .LINK_STAGES(LINK_STAGES),
        .SAFETY(SAFETY)
    ) u_wrap (
        .clk(clk),
        .rst_n(hub_rst_n),
        .func_rst_n(hub_func_rst_n[CTRL]),
        .win_rst_n(hub_win_rst_n[CTRL]),
        .pipe_wrap_link(link_down_wrap),
        .wrap_hub_link(link_up_wrap),
        .hub_wrap_win(win_down_wrap),
        .wrap_hub_win(win_up_wrap),
        .func_ce(func_ce[macro]),
        .func_we(func_we[macro]),
        .func_addr(func_addr[macro]),
        .func_wdata(func_wdata[macro]),
        .func_mask(func_mask[macro]),
        .func_re(func_re[macro]),
        .func_raddr(func_raddr[macro]),
        .func_rdata(func_rdata[macro]),
        .func_stall(func_stall[macro]),
        .func_ecc_corrected(func_ecc_corrected[macro]),
        .func_ecc_uncorrectable(func_ecc_uncorrectable[macro]),
        .win_req(win_req[macro]),
        .win_gnt(win_gnt[macro]),
        .mem_ce(mem_ce[macro]),
        .mem_we(mem_we[macro]),
        .mem_addr(mem_addr[macro]),
        .mem_wdata(mem_wdata[macro]),
        .mem_mask(mem_mask[macro]),
        .mem_re(mem_re[macro]),
        .mem_raddr(mem_raddr[macro]),
        .mem_rdata(mem_rdata[macro]),
        .mem_repair(wrap_mem_repair)
    );

    assign mem_spare_row_en[macro]   = wrap_mem_repair.row_en;
    assign mem_spare_row_addr[macro] = wrap_mem_repair.row_addr;
    assign mem_spare_col_en[macro]   = wrap_mem_repair.col_en;
    assign mem_spare_col_addr[macro] = wrap_mem_repair.col_addr;
  end

endmodule
