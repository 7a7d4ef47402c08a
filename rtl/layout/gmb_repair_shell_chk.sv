module gmb_repair_shell_chk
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
    input logic [SPARE_MAX-1:0] mem_spare_row_en,
    input logic [SPARE_MAX-1:0][ROW_W-1:0] mem_spare_row_addr,
    input logic [SPARE_MAX-1:0] row_hit,
    input logic macro_ce,
    input logic [RAM_ADDR_W-1:0] macro_addr
);

  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned DEPTH = int'(CFG.depth);
  localparam int unsigned COL_MUX = 1 << int'(CFG.col_mux_log2);
  localparam int unsigned ROWS = DEPTH / COL_MUX;
  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);

  // the macro holds the table entry and its spares
  initial begin
    assert (RAM_BITS == WIDTH + SPARE_COLS)
    else
      $error(
          "%m: %0d macro bits for %0d data bits and %0d spare columns", RAM_BITS, WIDTH, SPARE_COLS
      );
    assert (RAM_WORDS >= DEPTH + SPARE_ROWS * COL_MUX)
    else
      $error("%m: %0d macro words for %0d words and %0d spare rows", RAM_WORDS, DEPTH, SPARE_ROWS);
  end

  assert property (@(posedge clk) mem_ce |-> !$isunknown({mem_we, mem_addr}))
  else $error("%m: X on we or addr with ce");

  assert property (@(posedge clk) mem_ce && row_hit == '0 |-> mem_addr < ADDR_W'(DEPTH))
  else $error("%m: address %0d past the depth", mem_addr);

  assert property (@(posedge clk) macro_ce |-> macro_addr <= RAM_ADDR_W'(RAM_WORDS - 1))
  else $error("%m: macro address %0d past the macro", macro_addr);

  for (genvar k = 0; k < SPARE_MAX; k++) begin : g_spare
    if (k < SPARE_ROWS) begin : g_row
      assert property (@(posedge clk) mem_spare_row_en[k] |-> mem_spare_row_addr[k] < ROW_W'(ROWS))
      else $error("%m: spare row %0d on row %0d past the last row", k, mem_spare_row_addr[k]);
    end else begin : g_no_row
      assert property (@(posedge clk) mem_spare_row_en[k] !== 1'b1)
      else $error("%m: spare row %0d enabled but not fitted", k);
    end
  end

endmodule

bind gmb_repair_shell gmb_repair_shell_chk #(
    .CFG(CFG),
    .RAM_WORDS(RAM_WORDS),
    .RAM_BITS(RAM_BITS)
) u_repair_shell_chk (
    .clk(clk),
    .mem_ce(mem_ce),
    .mem_we(mem_we),
    .mem_addr(mem_addr),
    .mem_spare_row_en(mem_spare_row_en),
    .mem_spare_row_addr(mem_spare_row_addr),
    .row_hit(row_hit),
    .macro_ce(macro_ce),
    .macro_addr(macro_addr)
);
