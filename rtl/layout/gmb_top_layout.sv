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
    input logic [NUM_MACROS-1:0] func_re,
    input logic [NUM_MACROS-1:0][FUNC_ADDR_W-1:0] func_raddr,
    output logic [NUM_MACROS-1:0][FUNC_DATA_W-1:0] func_rdata,
    output logic [NUM_MACROS-1:0] func_stall,
    output logic [NUM_MACROS-1:0] func_ecc_corrected,
    output logic [NUM_MACROS-1:0] func_ecc_uncorrectable,
    output logic [NUM_MACROS-1:0] win_req,
    input logic [NUM_MACROS-1:0] win_gnt
);

  localparam gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = gmb_table_layout_pkg::MACRO_CFG;

  // platform macro behind each table entry, spare words and bits included
  localparam int unsigned RAM_WORDS_W = 16;
  localparam int unsigned RAM_BITS_W = 8;

  typedef struct packed {
    logic [RAM_WORDS_W-1:0] words;
    logic [RAM_BITS_W-1:0]  bits;
    logic                   two_port;
  } gmb_layout_ram_t;

  localparam gmb_layout_ram_t [NUM_MACROS-1:0] LAYOUT_RAM = {
    gmb_layout_ram_t'{words: RAM_WORDS_W'(128), bits: RAM_BITS_W'(64), two_port: 1'b1},
    gmb_layout_ram_t'{words: RAM_WORDS_W'(128), bits: RAM_BITS_W'(64), two_port: 1'b0},
    gmb_layout_ram_t'{words: RAM_WORDS_W'(2048), bits: RAM_BITS_W'(39), two_port: 1'b0},
    gmb_layout_ram_t'{words: RAM_WORDS_W'(256), bits: RAM_BITS_W'(34), two_port: 1'b0},
    gmb_layout_ram_t'{words: RAM_WORDS_W'(256), bits: RAM_BITS_W'(32), two_port: 1'b0}
  };

  // functional side at the hub's widths
  logic [NUM_MACROS-1:0][ADDR_W-1:0] core_addr;
  logic [NUM_MACROS-1:0][DATA_W-1:0] core_wdata;
  logic [NUM_MACROS-1:0][DATA_W-1:0] core_mask;
  logic [NUM_MACROS-1:0][ADDR_W-1:0] core_raddr;
  logic [NUM_MACROS-1:0][DATA_W-1:0] core_rdata;

  // collar side of the shells
  logic [NUM_MACROS-1:0] mem_ce;
  logic [NUM_MACROS-1:0] mem_we;
  logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_addr;
  logic [NUM_MACROS-1:0][DATA_W-1:0] mem_wdata;
  logic [NUM_MACROS-1:0][DATA_W-1:0] mem_mask;
  logic [NUM_MACROS-1:0] mem_re;
  logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_raddr;
  logic [NUM_MACROS-1:0][DATA_W-1:0] mem_rdata;
  logic [NUM_MACROS-1:0][SPARE_MAX-1:0] mem_spare_row_en;
  logic [NUM_MACROS-1:0][SPARE_MAX-1:0][ROW_W-1:0] mem_spare_row_addr;
  logic [NUM_MACROS-1:0][SPARE_MAX-1:0] mem_spare_col_en;
  logic [NUM_MACROS-1:0][SPARE_MAX-1:0][BIT_IDX_W-1:0] mem_spare_col_addr;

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
      .func_re(func_re),
      .func_raddr(core_raddr),
      .func_rdata(core_rdata),
      .func_stall(func_stall),
      .func_ecc_corrected(func_ecc_corrected),
      .func_ecc_uncorrectable(func_ecc_uncorrectable),
      .win_req(win_req),
      .win_gnt(win_gnt),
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

  for (genvar m = 0; m < NUM_MACROS; m++) begin : g_macro
    localparam int unsigned RAM_WORDS = int'(LAYOUT_RAM[m].words);
    localparam int unsigned RAM_BITS = int'(LAYOUT_RAM[m].bits);
    localparam int unsigned RAM_ADDR_W = clog2_min1(RAM_WORDS);

    // the platform macro must have the entry's ports
    if (cfg_two_port(MACRO_CFG[m]) != LAYOUT_RAM[m].two_port) begin : g_ports
      $error("%m: table entry %0d and its platform macro differ in ports", m);
    end

    // The macros have no write mask, so the functional port writes whole words only and
    // the collar sees a full mask.
    assign core_addr[m]  = ADDR_W'(func_addr[m]);
    assign core_wdata[m] = DATA_W'(func_wdata[m]);
    assign core_mask[m]  = '1;
    assign core_raddr[m] = ADDR_W'(func_raddr[m]);
    assign func_rdata[m] = core_rdata[m][FUNC_DATA_W-1:0];

    if (LAYOUT_RAM[m].two_port) begin : g_two_port
      logic ram_wen;
      logic [RAM_ADDR_W-1:0] ram_waddr;
      logic [RAM_BITS-1:0] ram_wdata;
      logic ram_ren;
      logic [RAM_ADDR_W-1:0] ram_raddr;
      logic [RAM_BITS-1:0] ram_rdata;

      gmb_repair_shell_2p #(
          .CFG(MACRO_CFG[m]),
          .RAM_WORDS(RAM_WORDS),
          .RAM_BITS(RAM_BITS)
      ) u_shell (
          .clk(clk),
          .mem_ce(mem_ce[m]),
          .mem_we(mem_we[m]),
          .mem_addr(mem_addr[m]),
          .mem_wdata(mem_wdata[m]),
          .mem_re(mem_re[m]),
          .mem_raddr(mem_raddr[m]),
          .mem_rdata(mem_rdata[m]),
          .mem_spare_row_en(mem_spare_row_en[m]),
          .mem_spare_row_addr(mem_spare_row_addr[m]),
          .mem_spare_col_en(mem_spare_col_en[m]),
          .mem_spare_col_addr(mem_spare_col_addr[m]),
          .macro_wen(ram_wen),
          .macro_waddr(ram_waddr),
          .macro_wdata(ram_wdata),
          .macro_ren(ram_ren),
          .macro_raddr(ram_raddr),
          .macro_rdata(ram_rdata)
      );

      gmb_layout_ram_2p #(
          .WORDS(RAM_WORDS),
          .BITS (RAM_BITS)
      ) u_ram (
          .clk(clk),
          .write_en(ram_wen),
          .write_addr(ram_waddr),
          .write_data(ram_wdata),
          .read_en(ram_ren),
          .read_addr(ram_raddr),
          .read_data(ram_rdata)
      );
    end else begin : g_one_port
      logic ram_ce;
      logic ram_we;
      logic [RAM_ADDR_W-1:0] ram_addr;
      logic [RAM_BITS-1:0] ram_wdata;
      logic [RAM_BITS-1:0] ram_rdata;

      gmb_repair_shell #(
          .CFG(MACRO_CFG[m]),
          .RAM_WORDS(RAM_WORDS),
          .RAM_BITS(RAM_BITS)
      ) u_shell (
          .clk(clk),
          .mem_ce(mem_ce[m]),
          .mem_we(mem_we[m]),
          .mem_addr(mem_addr[m]),
          .mem_wdata(mem_wdata[m]),
          .mem_rdata(mem_rdata[m]),
          .mem_spare_row_en(mem_spare_row_en[m]),
          .mem_spare_row_addr(mem_spare_row_addr[m]),
          .mem_spare_col_en(mem_spare_col_en[m]),
          .mem_spare_col_addr(mem_spare_col_addr[m]),
          .macro_ce(ram_ce),
          .macro_we(ram_we),
          .macro_addr(ram_addr),
          .macro_wdata(ram_wdata),
          .macro_rdata(ram_rdata)
      );

      gmb_layout_ram #(
          .WORDS(RAM_WORDS),
          .BITS (RAM_BITS)
      ) u_ram (
          .clk(clk),
          .ce(ram_ce),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );
    end
  end

  // the macros have no write mask, the one-port macros no read port, so the collars' mask
  // pins, the read port pins of those collars and the hub-wide bits past the functional
  // ports are left unread
  logic unused_layout;

  assign unused_layout = ^{mem_mask, mem_re, mem_raddr, core_rdata};

endmodule
