module gmb_repair_col_chk
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    input logic [SPARE_MAX-1:0] mem_spare_col_en,
    input logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] mem_spare_col_addr
);

  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);

  for (genvar k = 0; k < SPARE_MAX; k++) begin : g_spare
    if (k < SPARE_COLS) begin : g_col
      assert property (@(posedge clk) mem_spare_col_en[k] |-> mem_spare_col_addr[k] < BIT_IDX_W'(WIDTH))
      else $error("%m: spare column %0d on bit %0d past the width", k, mem_spare_col_addr[k]);
    end else begin : g_no_col
      assert property (@(posedge clk) mem_spare_col_en[k] !== 1'b1)
      else $error("%m: spare column %0d enabled but not fitted", k);
    end
  end

endmodule

bind gmb_repair_col gmb_repair_col_chk #(
    .CFG(CFG)
) u_repair_col_chk (
    .clk(clk),
    .mem_spare_col_en(mem_spare_col_en),
    .mem_spare_col_addr(mem_spare_col_addr)
);
