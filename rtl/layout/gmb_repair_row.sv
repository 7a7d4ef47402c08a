module gmb_repair_row
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned RAM_WORDS = 256,
    localparam int unsigned RAM_ADDR_W = clog2_min1(RAM_WORDS)
) (
    input logic [ADDR_W-1:0] mem_addr,
    input logic [SPARE_MAX-1:0] mem_spare_row_en,
    input logic [SPARE_MAX-1:0][ROW_W-1:0] mem_spare_row_addr,
    output logic [SPARE_MAX-1:0] row_hit,
    output logic [RAM_ADDR_W-1:0] macro_addr
);

  localparam int unsigned DEPTH = int'(CFG.depth);
  localparam int unsigned COL_MUX_LOG2 = int'(CFG.col_mux_log2);
  localparam int unsigned COL_MUX = 1 << COL_MUX_LOG2;
  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned ROW_BITS = int'(CFG.scramble.row_bits);
  localparam int unsigned ROW_IDX_W = $clog2(ROW_W);

  // physical row of the address, as the scrambling table places it
  logic [ROW_W-1:0] logical_row;
  logic [ROW_W-1:0] physical_row;

  assign logical_row = ROW_W'(mem_addr >> COL_MUX_LOG2);

  always_comb begin
    physical_row = logical_row;
    for (int j = 0; j < int'(ROW_BITS); j++) begin
      physical_row[ROW_IDX_W'(CFG.scramble.row_sel[j])] = logical_row[j] ^ CFG.scramble.row_inv[j];
    end
  end

  // spare rows are the words past DEPTH, one column-mux group each; slot 0 wins a tie
  always_comb begin
    row_hit = '0;
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      row_hit[k] = mem_spare_row_en[k] && (mem_spare_row_addr[k] == physical_row);
    end
  end

  always_comb begin
    macro_addr = RAM_ADDR_W'(mem_addr);
    for (int k = int'(SPARE_ROWS) - 1; k >= 0; k--) begin
      if (row_hit[k]) begin
        macro_addr = RAM_ADDR_W'(DEPTH + k * COL_MUX) | RAM_ADDR_W'(mem_addr & ADDR_W'(COL_MUX - 1));
      end
    end
  end

  // address bits past the macro and spare pins of slots that are not fitted
  logic unused_pins;

  assign unused_pins = ^{mem_addr, mem_spare_row_en, mem_spare_row_addr};

endmodule
