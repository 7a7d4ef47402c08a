module gmb_repair_col
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned RAM_BITS = 32
) (
    input logic clk,

    input logic [DATA_W-1:0] mem_wdata,
    output logic [DATA_W-1:0] mem_rdata,
    input logic [SPARE_MAX-1:0] mem_spare_col_en,
    input logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] mem_spare_col_addr,

    output logic [RAM_BITS-1:0] macro_wdata,
    input  logic [RAM_BITS-1:0] macro_rdata
);

  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);
  localparam int unsigned READ_LAT = (CFG.read_latency == 2'd2) ? 2 : 1;

  // spare columns are the bits past WIDTH, each written with the data bit it replaces
  always_comb begin
    macro_wdata = RAM_BITS'(mem_wdata[WIDTH-1:0]);
    for (int k = 0; k < int'(SPARE_COLS); k++) begin
      macro_wdata[WIDTH+k] = 1'b0;
      for (int unsigned b = 0; b < WIDTH; b++) begin
        if (mem_spare_col_addr[k] == BIT_IDX_W'(b)) begin
          macro_wdata[WIDTH+k] = mem_wdata[b];
        end
      end
    end
  end

  logic [WIDTH-1:0] read_data;

  always_comb begin
    read_data = macro_rdata[WIDTH-1:0];
    for (int unsigned b = 0; b < WIDTH; b++) begin
      for (int k = int'(SPARE_COLS) - 1; k >= 0; k--) begin
        if (mem_spare_col_en[k] && mem_spare_col_addr[k] == BIT_IDX_W'(b)) begin
          read_data[b] = macro_rdata[WIDTH+k];
        end
      end
    end
  end

  // read latency 2: the register loads on every clk, because the macro's read data only
  // changes after a read, so it needs neither an enable nor a reset
  if (READ_LAT == 2) begin : g_out_reg
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      read_data_q <= read_data;
    end

    assign mem_rdata = DATA_W'(read_data_q);
  end else begin : g_out_wire
    logic unused_clk;

    assign unused_clk = clk;
    assign mem_rdata  = DATA_W'(read_data);
  end

  // data bits past the macro and spare pins of slots that are not fitted
  logic unused_pins;

  assign unused_pins = ^{mem_wdata, mem_spare_col_en, mem_spare_col_addr};

endmodule
