module gmb_repair_shell_2p
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned RAM_WORDS = 128,
    parameter int unsigned RAM_BITS = 64,
    localparam int unsigned RAM_ADDR_W = clog2_min1(RAM_WORDS)
) (
    input logic clk,

    input logic mem_ce,
    input logic mem_we,
    input logic [ADDR_W-1:0] mem_addr,
    input logic [DATA_W-1:0] mem_wdata,
    input logic mem_re,
    input logic [ADDR_W-1:0] mem_raddr,
    output logic [DATA_W-1:0] mem_rdata,
    input logic [SPARE_MAX-1:0] mem_spare_row_en,
    input logic [SPARE_MAX-1:0][ROW_W-1:0] mem_spare_row_addr,
    input logic [SPARE_MAX-1:0] mem_spare_col_en,
    input logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] mem_spare_col_addr,

    output logic macro_wen,
    output logic [RAM_ADDR_W-1:0] macro_waddr,
    output logic [RAM_BITS-1:0] macro_wdata,
    output logic macro_ren,
    output logic [RAM_ADDR_W-1:0] macro_raddr,
    input logic [RAM_BITS-1:0] macro_rdata
);

  // both ports steered by the same spare rows
  logic [SPARE_MAX-1:0] write_row_hit;
  logic [SPARE_MAX-1:0] read_row_hit;

  gmb_repair_row #(
      .CFG(CFG),
      .RAM_WORDS(RAM_WORDS)
  ) u_write_row (
      .mem_addr(mem_addr),
      .mem_spare_row_en(mem_spare_row_en),
      .mem_spare_row_addr(mem_spare_row_addr),
      .row_hit(write_row_hit),
      .macro_addr(macro_waddr)
  );

  gmb_repair_row #(
      .CFG(CFG),
      .RAM_WORDS(RAM_WORDS)
  ) u_read_row (
      .mem_addr(mem_raddr),
      .mem_spare_row_en(mem_spare_row_en),
      .mem_spare_row_addr(mem_spare_row_addr),
      .row_hit(read_row_hit),
      .macro_addr(macro_raddr)
  );

  assign macro_wen = mem_ce && mem_we;
  assign macro_ren = mem_re;

  // spare column steering and read data
  gmb_repair_col #(
      .CFG(CFG),
      .RAM_BITS(RAM_BITS)
  ) u_col (
      .clk(clk),
      .mem_wdata(mem_wdata),
      .mem_rdata(mem_rdata),
      .mem_spare_col_en(mem_spare_col_en),
      .mem_spare_col_addr(mem_spare_col_addr),
      .macro_wdata(macro_wdata),
      .macro_rdata(macro_rdata)
  );

  // the row hits, which only the checker reads
  logic unused_pins;

  assign unused_pins = ^{write_row_hit, read_row_hit};

endmodule
