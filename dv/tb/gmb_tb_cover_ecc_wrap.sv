module gmb_tb_cover_ecc_wrap
  import gmb_pkg::*;
  import gmb_tb_cover_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned MACRO_INDEX = 0
) (
    input logic clk,
    input gmb_ecc_mode_e ecc_mode,
    input logic test_mode,
    input logic win_open,
    input logic mem_ce,
    input logic mem_we,
    input logic [DATA_W-1:0] inject
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned DATA_BITS = int'(CFG.data_width);
  localparam int unsigned WIDTH = int'(CFG.width);
  localparam logic [DATA_W-1:0] DATA_MASK = (DATA_W'(1) << DATA_BITS) - 1'b1;
  localparam logic [DATA_W-1:0] RAW_MASK = (DATA_W'(1) << WIDTH) - 1'b1;
  localparam logic [DATA_W-1:0] CHECK_MASK = RAW_MASK & ~DATA_MASK;
  localparam logic [DATA_W-1:0] WRAP_MASK = DATA_W'(1) | (DATA_W'(1) << (WIDTH - 1));

  inject_kind_e kind;
  logic [7:0] count;

  always_comb begin
    count = 8'($countones(inject & RAW_MASK));
    kind  = INJECT_NONE;
    if (count == 8'd1) begin
      kind = ((inject & CHECK_MASK) != '0) ? INJECT1_CHECK : INJECT1_DATA;
    end else if (count == 8'd2) begin
      if ((inject & WRAP_MASK) == WRAP_MASK) kind = INJECT2_WRAP;
      else if ((inject & DATA_MASK) == '0) kind = INJECT2_CHECK;
      else if ((inject & CHECK_MASK) == '0) kind = INJECT2_DATA;
      else kind = INJECT2_DATA_CHECK;
    end
  end

  always @(posedge clk) begin
    gmb_tb_cover_pkg::ecc_mode[MACRO_INDEX] <= ecc_mode;
    gmb_tb_cover_pkg::ecc_inject[MACRO_INDEX] <= (test_mode && !win_open && mem_ce && mem_we) ?
        kind : INJECT_NONE;
  end

endmodule
