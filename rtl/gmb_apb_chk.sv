module gmb_apb_chk
  import gmb_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pslverr,
    input logic [REG_DATA_W-1:0] prdata,
    input logic apb_regs_valid,
    input logic regs_apb_ready,
    input logic regs_apb_rsp_valid,
    input logic held,
    input logic held_error,
    input logic [REG_DATA_W-1:0] held_rdata
);

  logic accept;
  logic transfer_end;
  logic [1:0] accesses_q;

  assign accept = apb_regs_valid && regs_apb_ready;
  assign transfer_end = pready || !psel;

  // register accesses of the transfer in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accesses_q <= '0;
    end else if (transfer_end) begin
      accesses_q <= '0;
    end else if (accept && (accesses_q != 2'd3)) begin
      accesses_q <= accesses_q + 2'd1;
    end
  end

  // reset
  pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  // one register access per transfer
  request_only_when_selected :
  assert property (@(posedge clk) disable iff (!rst_n) apb_regs_valid |-> psel);

  one_access_per_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (accesses_q == '0));

  response_after_its_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (accesses_q == 2'd1));

  // response
  pready_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (psel && penable));

  pready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  prdata_zero_unless_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!pready || pslverr || pwrite) |-> (prdata == '0));

  held_response_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (held && !pready && psel) |=> $stable(
      {held_error, held_rdata}
  ));

  no_response_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> !regs_apb_rsp_valid);

endmodule
