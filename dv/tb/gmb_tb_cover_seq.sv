module gmb_tb_cover_seq (
    input logic clk,
    input logic rst_n,
    input logic run_q,
    input logic elem_pause,
    input logic elem_done,
    input logic elem_end
);

  timeunit 1ps; timeprecision 1ps;

  logic stop_q = 1'b0;
  logic boundary;
  logic pause;
  logic last_address;

  // where a lane stands when a full log or fail FIFO stops the run clock
  covergroup log_stop_cg;
    cp_boundary: coverpoint boundary {bins hit = {1};}
    cp_pause: coverpoint pause {bins hit = {1};}
    cp_last_address: coverpoint last_address {bins hit = {1};}
  endgroup

  log_stop_cg log_stop = new();

  always @(posedge clk) begin
    stop_q <= gmb_tb_cover_pkg::log_stop;
    if (rst_n && run_q && gmb_tb_cover_pkg::log_stop && !stop_q) begin
      boundary = elem_done && !elem_pause;
      pause = elem_pause;
      last_address = elem_end && !elem_pause;
      log_stop.sample();
    end
  end

endmodule
