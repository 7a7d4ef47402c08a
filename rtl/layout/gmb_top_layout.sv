module gmb_top_layout
  import gmb_pkg::*;
#(
    parameter int unsigned LINK_STAGES = 1,
    parameter int unsigned LOG_DEPTH = 64,
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT,
    localparam int unsigned NUM_MACROS = gmb_table_layout_pkg::NUM_MACROS,
    localparam int unsigned NUM_CTRLS = gmb_table_layout_pkg::NUM_CTRLS,
    localparam int unsigned FUNC_ADDR_W = 11,
    localparam int unsigned FUNC_DATA_W = 62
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

    input logic PSEL,
    input logic PENABLE,
    input logic PWRITE,
    input logic [REG_ADDR_W-1:0] PADDR,
    input logic [REG_DATA_W-1:0] PWDATA,
    input logic [3:0] PSTRB,
    input logic [2:0] PPROT,
    output logic PREADY,
    output logic [REG_DATA_W-1:0] PRDATA,
    output logic PSLVERR,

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
    input logic [NUM_MACROS-1:0][FUNC_ADDR_W-1:0] func_addr,
    input logic [NUM_MACROS-1:0][FUNC_DATA_W-1:0] func_wdata,
    output logic [NUM_MACROS-1:0][FUNC_DATA_W-1:0] func_rdata,
    output logic [NUM_MACROS-1:0] func_stall,
    output logic [NUM_MACROS-1:0] win_req,
    input logic [NUM_MACROS-1:0] win_gnt
);

  localparam gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = gmb_table_layout_pkg::MACRO_CFG;

  // functional side at the hub's widths
  logic [NUM_MACROS-1:0][ADDR_W-1:0] core_addr;
  logic [NUM_MACROS-1:0][DATA_W-1:0] core_wdata;
  logic [NUM_MACROS-1:0][DATA_W-1:0] core_mask;
  logic [NUM_MACROS-1:0][DATA_W-1:0] core_rdata;

  // collar side of the shells
  logic [NUM_MACROS-1:0] mem_ce;
  logic [NUM_MACROS-1:0] mem_we;
  logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_addr;
  logic [NUM_MACROS-1:0][DATA_W-1:0] mem_wdata;
  logic [NUM_MACROS-1:0][DATA_W-1:0] mem_mask;
  logic [NUM_MACROS-1:0][DATA_W-1:0] mem_rdata;
  logic [NUM_MACROS-1:0][SPARE_MAX-1:0] mem_spare_row_en;
  logic [NUM_MACROS-1:0][SPARE_MAX-1:0][ROW_W-1:0] mem_spare_row_addr;
  logic [NUM_MACROS-1:0][SPARE_MAX-1:0] mem_spare_col_en;
  logic [NUM_MACROS-1:0][SPARE_MAX-1:0][BIT_IDX_W-1:0] mem_spare_col_addr;

  // The macros have no write mask, so the functional port writes whole words only and
  // the collars see a full mask.
  for (genvar m = 0; m < NUM_MACROS; m++) begin : g_func
    assign core_addr[m]  = ADDR_W'(func_addr[m]);
    assign core_wdata[m] = DATA_W'(func_wdata[m]);
    assign core_mask[m]  = '1;
    assign func_rdata[m] = core_rdata[m][FUNC_DATA_W-1:0];
  end

  gmb_top_safety #(
      .NUM_MACROS(NUM_MACROS),
      .NUM_CTRLS(NUM_CTRLS),
      .MACRO_CFG(MACRO_CFG),
      .LINK_STAGES(LINK_STAGES),
      .LOG_DEPTH(LOG_DEPTH),
      .BUDGET_RESET(gmb_table_layout_pkg::BUDGET_RESET),
      .IDCODE(IDCODE)
  ) u_safety (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .PSEL(PSEL),
      .PENABLE(PENABLE),
      .PWRITE(PWRITE),
      .PADDR(PADDR),
      .PWDATA(PWDATA),
      .PSTRB(PSTRB),
      .PPROT(PPROT),
      .PREADY(PREADY),
      .PRDATA(PRDATA),
      .PSLVERR(PSLVERR),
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
      .func_ce(func_ce),
      .func_we(func_we),
      .func_addr(core_addr),
      .func_wdata(core_wdata),
      .func_mask(core_mask),
      .func_rdata(core_rdata),
      .func_stall(func_stall),
      .win_req(win_req),
      .win_gnt(win_gnt),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_wdata(mem_wdata),
      .mem_mask(mem_mask),
      .mem_rdata(mem_rdata),
      .mem_spare_row_en(mem_spare_row_en),
      .mem_spare_row_addr(mem_spare_row_addr),
      .mem_spare_col_en(mem_spare_col_en),
      .mem_spare_col_addr(mem_spare_col_addr)
  );

  // macro 0: 256 x 32, no spares
  localparam int unsigned RAM0_WORDS = 256;
  localparam int unsigned RAM0_BITS = 32;
  localparam int unsigned RAM0_ADDR_W = 8;

  logic ram0_ce;
  logic ram0_we;
  logic [RAM0_ADDR_W-1:0] ram0_addr;
  logic [RAM0_BITS-1:0] ram0_wdata;
  logic [RAM0_BITS-1:0] ram0_rdata;

  gmb_repair_shell #(
      .CFG(MACRO_CFG[0]),
      .RAM_WORDS(RAM0_WORDS),
      .RAM_BITS(RAM0_BITS)
  ) u_shell0 (
      .clk(clk),
      .mem_ce(mem_ce[0]),
      .mem_we(mem_we[0]),
      .mem_addr(mem_addr[0]),
      .mem_wdata(mem_wdata[0]),
      .mem_rdata(mem_rdata[0]),
      .mem_spare_row_en(mem_spare_row_en[0]),
      .mem_spare_row_addr(mem_spare_row_addr[0]),
      .mem_spare_col_en(mem_spare_col_en[0]),
      .mem_spare_col_addr(mem_spare_col_addr[0]),
      .macro_ce(ram0_ce),
      .macro_we(ram0_we),
      .macro_addr(ram0_addr),
      .macro_wdata(ram0_wdata),
      .macro_rdata(ram0_rdata)
  );

  fakeram7_256x32 u_ram0 (
      .clk(clk),
      .ce_in(ram0_ce),
      .we_in(ram0_we),
      .addr_in(ram0_addr),
      .wd_in(ram0_wdata),
      .rd_out(ram0_rdata)
  );

  // macro 1: 256 x 34, data bits 31:0 and two spare columns
  localparam int unsigned RAM1_WORDS = 256;
  localparam int unsigned RAM1_BITS = 34;
  localparam int unsigned RAM1_ADDR_W = 8;

  logic ram1_ce;
  logic ram1_we;
  logic [RAM1_ADDR_W-1:0] ram1_addr;
  logic [RAM1_BITS-1:0] ram1_wdata;
  logic [RAM1_BITS-1:0] ram1_rdata;

  gmb_repair_shell #(
      .CFG(MACRO_CFG[1]),
      .RAM_WORDS(RAM1_WORDS),
      .RAM_BITS(RAM1_BITS)
  ) u_shell1 (
      .clk(clk),
      .mem_ce(mem_ce[1]),
      .mem_we(mem_we[1]),
      .mem_addr(mem_addr[1]),
      .mem_wdata(mem_wdata[1]),
      .mem_rdata(mem_rdata[1]),
      .mem_spare_row_en(mem_spare_row_en[1]),
      .mem_spare_row_addr(mem_spare_row_addr[1]),
      .mem_spare_col_en(mem_spare_col_en[1]),
      .mem_spare_col_addr(mem_spare_col_addr[1]),
      .macro_ce(ram1_ce),
      .macro_we(ram1_we),
      .macro_addr(ram1_addr),
      .macro_wdata(ram1_wdata),
      .macro_rdata(ram1_rdata)
  );

  fakeram7_256x34 u_ram1 (
      .clk(clk),
      .ce_in(ram1_ce),
      .we_in(ram1_we),
      .addr_in(ram1_addr),
      .wd_in(ram1_wdata),
      .rd_out(ram1_rdata)
  );

  // macro 2: 2,048 x 39, 2,040 words and two spare rows, read latency 2
  localparam int unsigned RAM2_WORDS = 2048;
  localparam int unsigned RAM2_BITS = 39;
  localparam int unsigned RAM2_ADDR_W = 11;

  logic ram2_ce;
  logic ram2_we;
  logic [RAM2_ADDR_W-1:0] ram2_addr;
  logic [RAM2_BITS-1:0] ram2_wdata;
  logic [RAM2_BITS-1:0] ram2_rdata;

  gmb_repair_shell #(
      .CFG(MACRO_CFG[2]),
      .RAM_WORDS(RAM2_WORDS),
      .RAM_BITS(RAM2_BITS)
  ) u_shell2 (
      .clk(clk),
      .mem_ce(mem_ce[2]),
      .mem_we(mem_we[2]),
      .mem_addr(mem_addr[2]),
      .mem_wdata(mem_wdata[2]),
      .mem_rdata(mem_rdata[2]),
      .mem_spare_row_en(mem_spare_row_en[2]),
      .mem_spare_row_addr(mem_spare_row_addr[2]),
      .mem_spare_col_en(mem_spare_col_en[2]),
      .mem_spare_col_addr(mem_spare_col_addr[2]),
      .macro_ce(ram2_ce),
      .macro_we(ram2_we),
      .macro_addr(ram2_addr),
      .macro_wdata(ram2_wdata),
      .macro_rdata(ram2_rdata)
  );

  fakeram7_2048x39 u_ram2 (
      .clk(clk),
      .ce_in(ram2_ce),
      .we_in(ram2_we),
      .addr_in(ram2_addr),
      .wd_in(ram2_wdata),
      .rd_out(ram2_rdata)
  );

  // macro 3: 128 x 64, 124 words, one spare row and two spare columns
  localparam int unsigned RAM3_WORDS = 128;
  localparam int unsigned RAM3_BITS = 64;
  localparam int unsigned RAM3_ADDR_W = 7;

  logic ram3_ce;
  logic ram3_we;
  logic [RAM3_ADDR_W-1:0] ram3_addr;
  logic [RAM3_BITS-1:0] ram3_wdata;
  logic [RAM3_BITS-1:0] ram3_rdata;

  gmb_repair_shell #(
      .CFG(MACRO_CFG[3]),
      .RAM_WORDS(RAM3_WORDS),
      .RAM_BITS(RAM3_BITS)
  ) u_shell3 (
      .clk(clk),
      .mem_ce(mem_ce[3]),
      .mem_we(mem_we[3]),
      .mem_addr(mem_addr[3]),
      .mem_wdata(mem_wdata[3]),
      .mem_rdata(mem_rdata[3]),
      .mem_spare_row_en(mem_spare_row_en[3]),
      .mem_spare_row_addr(mem_spare_row_addr[3]),
      .mem_spare_col_en(mem_spare_col_en[3]),
      .mem_spare_col_addr(mem_spare_col_addr[3]),
      .macro_ce(ram3_ce),
      .macro_we(ram3_we),
      .macro_addr(ram3_addr),
      .macro_wdata(ram3_wdata),
      .macro_rdata(ram3_rdata)
  );

  fakeram7_128x64 u_ram3 (
      .clk(clk),
      .ce_in(ram3_ce),
      .we_in(ram3_we),
      .addr_in(ram3_addr),
      .wd_in(ram3_wdata),
      .rd_out(ram3_rdata)
  );

  // the macros have no write mask, so the collars' mask pins and the hub-wide bits past
  // the functional ports are left unread
  logic unused_layout;

  assign unused_layout = ^{mem_mask, core_rdata};

endmodule
