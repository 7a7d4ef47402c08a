module gmb_repair_shell
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned RAM_WORDS = 256,
    parameter int unsigned RAM_BITS = 32,
    localparam int unsigned RAM_ADDR_W = clog2_min1(RAM_WORDS)
) (
    input logic clk,

    input logic mem_ce,
    input logic mem_we,
    input logic [ADDR_W-1:0] mem_addr,
    input logic [DATA_W-1:0] mem_wdata,
    output logic [DATA_W-1:0] mem_rdata,
    input logic [SPARE_MAX-1:0] mem_spare_row_en,
    input logic [SPARE_MAX-1:0][ROW_W-1:0] mem_spare_row_addr,
    input logic [SPARE_MAX-1:0] mem_spare_col_en,
    input logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] mem_spare_col_addr,

    output logic macro_ce,
    output logic macro_we,
    output logic [RAM_ADDR_W-1:0] macro_addr,
    output logic [RAM_BITS-1:0] macro_wdata,
    input logic [RAM_BITS-1:0] macro_rdata
);

  // spare row steering
  logic [SPARE_MAX-1:0] row_hit;

  gmb_repair_row #(
      .CFG(CFG),
      .RAM_WORDS(RAM_WORDS)
  ) u_row (
      .mem_addr(mem_addr),
      .mem_spare_row_en(mem_spare_row_en),
      .mem_spare_row_addr(mem_spare_row_addr),
      .row_hit(row_hit),
      .macro_addr(macro_addr)
  );

  assign macro_ce = mem_ce;
  assign macro_we = mem_we;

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

  assign unused_pins = ^row_hit;

endmodule
