module gmb_repair_shell_2p_chk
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
    input logic mem_re,
    input logic [ADDR_W-1:0] mem_raddr,
    input logic [SPARE_MAX-1:0] mem_spare_row_en,
    input logic [SPARE_MAX-1:0][ROW_W-1:0] mem_spare_row_addr,
    input logic [SPARE_MAX-1:0] write_row_hit,
    input logic [SPARE_MAX-1:0] read_row_hit,
    input logic macro_wen,
    input logic [RAM_ADDR_W-1:0] macro_waddr,
    input logic macro_ren,
    input logic [RAM_ADDR_W-1:0] macro_raddr
);

  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned DEPTH = int'(CFG.depth);
  localparam int unsigned COL_MUX = 1 << int'(CFG.col_mux_log2);
  localparam int unsigned ROWS = DEPTH / COL_MUX;
  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);

  // the macro holds the table entry and its spares
  initial begin
    assert (cfg_two_port(CFG))
    else $error("%m: two-port shell on a single-port table entry");
    assert (RAM_BITS == WIDTH + SPARE_COLS)
    else
      $error(
          "%m: %0d macro bits for %0d data bits and %0d spare columns", RAM_BITS, WIDTH, SPARE_COLS
      );
    assert (RAM_WORDS >= DEPTH + SPARE_ROWS * COL_MUX)
    else
      $error("%m: %0d macro words for %0d words and %0d spare rows", RAM_WORDS, DEPTH, SPARE_ROWS);
  end

  // write port
  assert property (@(posedge clk) mem_ce |-> !$isunknown(mem_we))
  else $error("%m: X on we with ce");

  assert property (@(posedge clk) mem_ce && mem_we |-> !$isunknown(mem_addr))
  else $error("%m: X on addr with a write");

  assert property (@(posedge clk) mem_ce && mem_we && write_row_hit == '0 |-> mem_addr < ADDR_W'(DEPTH))
  else $error("%m: write address %0d past the depth", mem_addr);

  assert property (@(posedge clk) macro_wen |-> macro_waddr <= RAM_ADDR_W'(RAM_WORDS - 1))
  else $error("%m: macro write address %0d past the macro", macro_waddr);

  // read port
  assert property (@(posedge clk) mem_re |-> !$isunknown(mem_raddr))
  else $error("%m: X on raddr with a read");

  assert property (@(posedge clk) mem_re && read_row_hit == '0 |-> mem_raddr < ADDR_W'(DEPTH))
  else $error("%m: read address %0d past the depth", mem_raddr);

  assert property (@(posedge clk) macro_ren |-> macro_raddr <= RAM_ADDR_W'(RAM_WORDS - 1))
  else $error("%m: macro read address %0d past the macro", macro_raddr);

  // the shell keeps two ports on two macro words apart
  assert property (@(posedge clk) macro_wen && macro_ren && mem_addr != mem_raddr |->
                   macro_waddr != macro_raddr)
  else
    $error(
        "%m: write of %0d and read of %0d meet on macro word %0d", mem_addr, mem_raddr, macro_waddr
    );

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

bind gmb_repair_shell_2p gmb_repair_shell_2p_chk #(
    .CFG(CFG),
    .RAM_WORDS(RAM_WORDS),
    .RAM_BITS(RAM_BITS)
) u_repair_shell_2p_chk (
    .clk(clk),
    .mem_ce(mem_ce),
    .mem_we(mem_we),
    .mem_addr(mem_addr),
    .mem_re(mem_re),
    .mem_raddr(mem_raddr),
    .mem_spare_row_en(mem_spare_row_en),
    .mem_spare_row_addr(mem_spare_row_addr),
    .write_row_hit(write_row_hit),
    .read_row_hit(read_row_hit),
    .macro_wen(macro_wen),
    .macro_waddr(macro_waddr),
    .macro_ren(macro_ren),
    .macro_raddr(macro_raddr)
);
