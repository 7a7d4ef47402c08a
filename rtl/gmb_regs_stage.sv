module gmb_regs_stage
  import gmb_pkg::*;
#(
    parameter int unsigned DECODE_W = 1,
    parameter int unsigned WDATA_W  = REG_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // accept stage
    input logic [DECODE_W-1:0] area_stage_decode,
    input logic area_stage_write,
    input logic area_stage_strb_bad,
    input logic [WDATA_W-1:0] area_stage_wdata,
    input logic area_stage_load,
    input logic area_stage_accept,

    // execute stage
    output logic stage_area_valid_q,
    output logic [DECODE_W-1:0] stage_area_decode_q,
    output logic stage_area_write_q,
    output logic stage_area_partial_q,
    output logic [WDATA_W-1:0] stage_area_wdata_q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_area_valid_q   <= 1'b0;
      stage_area_decode_q  <= '0;
      stage_area_write_q   <= 1'b0;
      stage_area_partial_q <= 1'b0;
    end else begin
      stage_area_valid_q <= area_stage_accept;
      if (area_stage_load) begin
        stage_area_decode_q  <= area_stage_decode;
        stage_area_write_q   <= area_stage_write;
        stage_area_partial_q <= area_stage_write && area_stage_strb_bad;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (area_stage_load) begin
      stage_area_wdata_q <= area_stage_wdata;
    end
  end

endmodule
