module gmb_fail_fifo_chk
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned DEPTH = 8
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic lane_fifo_run_en,
    input logic compare_fifo_push,
    input gmb_fail_t compare_fifo_entry,
    input logic wrap_fifo_pop,
    input logic push,
    input logic [7:0] count
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned WIDTH = (CFG.width == '0) ? 1 : int'(CFG.width);

  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < 8'(DEPTH))
  else $error("fail fifo overflow");

  assert property (@(posedge clk) disable iff (!rst_n) wrap_fifo_pop |-> count != '0)
  else $error("fail fifo underflow");

  assert property (@(posedge clk) disable iff (!rst_n) compare_fifo_push |-> lane_fifo_run_en)
  else $error("fail fifo push outside a run cycle");

  // the narrow storage must lose nothing
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> (compare_fifo_entry.fail_bits >> WIDTH) == '0 &&
      int'(compare_fifo_entry.addr) < int'(CFG.depth) &&
      int'(compare_fifo_entry.row) < int'(cfg_rows(
      CFG
  )) && int'(compare_fifo_entry.col) < int'(cfg_col_mux(
      CFG
  )) && int'(compare_fifo_entry.walk) < int'(WIDTH))
  else $error("fail entry field out of the macro's range");

endmodule
