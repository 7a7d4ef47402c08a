module gmb_tb_cover_log
  import gmb_pkg::*;
#(
    parameter int unsigned CTRL_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic log_write,
    input gmb_log_t log_entry
);

  timeunit 1ps; timeprecision 1ps;

  always @(posedge clk) begin
    gmb_tb_cover_pkg::log_write[CTRL_INDEX] <= rst_n && log_write;
    gmb_tb_cover_pkg::log_concurrent[CTRL_INDEX] <= log_entry.fail.concurrent;
    gmb_tb_cover_pkg::log_macro[CTRL_INDEX] <= log_entry.macro;
    gmb_tb_cover_pkg::log_info[CTRL_INDEX] <= log_entry.fail.info;
    gmb_tb_cover_pkg::log_class[CTRL_INDEX] <= log_entry.fail.ecc_class;
  end

endmodule
