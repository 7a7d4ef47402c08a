module gmb_tb_apb_chk
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_CTRLS  = 1,
    parameter int unsigned NUM_MACROS = 1
) (
    input logic clk,
    input logic check_en,
    input logic PSEL,
    input logic PENABLE,
    input logic PWRITE,
    input logic PREADY,
    input logic [REG_DATA_W-1:0] PRDATA,
    input logic PSLVERR,
    input logic [NUM_CTRLS-1:0] safety_error,
    input logic [NUM_MACROS-1:0] win_req
);

  // APB4 rules on the slave side
  logic apb_done;
  logic apb_read_done;

  assign apb_done = PSEL && PENABLE && PREADY;
  assign apb_read_done = apb_done && !PWRITE;

  assert property (@(posedge clk) disable iff (!check_en) apb_done |-> !$isunknown(PSLVERR))
  else $error("PSLVERR unknown with PREADY");

  assert property (@(posedge clk) disable iff (!check_en) apb_read_done && !PSLVERR |-> !$isunknown(
      PRDATA
  ))
  else $error("PRDATA unknown in a read response");

  assert property (@(posedge clk) disable iff (!check_en) apb_read_done && PSLVERR |-> PRDATA == '0)
  else $error("PRDATA not 0 with PSLVERR");

  assert property (@(posedge clk) disable iff (!check_en) !$isunknown(safety_error))
  else $error("X on safety_error");

  assert property (@(posedge clk) disable iff (!check_en) !$isunknown(win_req))
  else $error("X on win_req");

endmodule
