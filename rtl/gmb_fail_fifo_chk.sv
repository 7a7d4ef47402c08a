module gmb_fail_fifo_chk
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned LOW_MARGIN = 7
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic lane_fifo_flush,
    input logic lane_fifo_run_en,
    input logic compare_fifo_push,
    input gmb_fail_t compare_fifo_entry,
    input logic wrap_fifo_pop,
    input gmb_fail_t fifo_wrap_head,
    input logic fifo_wrap_empty,
    input logic fifo_wrap_low,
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

  // reference queue of every entry pushed and not yet popped
  localparam int unsigned MODEL_PTR_W = $clog2(DEPTH + 1);

  gmb_fail_t [DEPTH:0] model_q;
  logic [MODEL_PTR_W-1:0] model_wr_q;
  logic [MODEL_PTR_W-1:0] model_rd_q;
  logic [7:0] model_count_q;
  logic model_pop;

  assign model_pop = wrap_fifo_pop && !lane_fifo_flush && model_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr_q <= '0;
      model_rd_q <= '0;
      model_count_q <= '0;
    end else if (lane_fifo_flush) begin
      model_wr_q <= '0;
      model_rd_q <= '0;
      model_count_q <= '0;
    end else begin
      if (push) begin
        model_q[model_wr_q] <= compare_fifo_entry;
        model_wr_q <= model_wr_q == MODEL_PTR_W'(DEPTH) ? '0 : model_wr_q + 1'b1;
      end
      if (model_pop) begin
        model_rd_q <= model_rd_q == MODEL_PTR_W'(DEPTH) ? '0 : model_rd_q + 1'b1;
      end
      model_count_q <= model_count_q + 8'(push) - 8'(model_pop);
    end
  end

  // every entry leaves once, in order and unchanged
  assert property (@(posedge clk) disable iff (!rst_n)
      model_pop |-> fifo_wrap_head == model_q[model_rd_q])
  else $error("fail fifo head is not the oldest entry pushed");

  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_wrap_empty == (model_count_q == '0) && count == model_count_q)
  else $error("fail fifo level differs from its pushes and pops");

  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_wrap_low == (model_count_q >= 8'(DEPTH - LOW_MARGIN)))
  else $error("fail fifo low flag differs from its level");

endmodule
