module gmb_lane_chk
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned LINK_STAGES = 3
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic wrap_lane_run_en,
    input logic lane_flush,
    input logic [STAMP_W-1:0] wrap_lane_run_count,
    input gmb_issue_t issue_lane_op,
    input logic issue_lane_busy,
    input logic lane_collar_ce,
    input logic compare_fifo_push,
    input gmb_fail_t compare_fifo_entry,
    input logic lane_wrap_fifo_low
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned READ_LAT = (CFG.read_latency == 2'd2) ? 2 : 1;
  // a read issued in run cycle i pushes in run cycle i + RL + 4
  localparam int unsigned PUSH_LAT = READ_LAT + COMPARE_LAT - 1;
  localparam bit TWO_PORT = cfg_two_port(CFG);

  logic op_read;

  assign op_read = issue_lane_op.valid & ~issue_lane_op.write;

  logic [PUSH_LAT-1:0] read_valid_q;
  logic [PUSH_LAT-1:0][STAMP_W-1:0] read_count_q;
  logic pushed_q;
  logic [STAMP_W-1:0] last_stamp_q;
  logic stop_due;

  // issue run count of every read, carried to its push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      read_count_q <= '0;
    end else if (lane_flush) begin
      read_valid_q <= '0;
    end else if (wrap_lane_run_en) begin
      read_valid_q <= {read_valid_q[PUSH_LAT-2:0], op_read | issue_lane_op.cread};
      read_count_q <= {read_count_q[PUSH_LAT-2:0], wrap_lane_run_count};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= 1'b0;
      last_stamp_q <= '0;
    end else if (lane_flush) begin
      pushed_q <= 1'b0;
    end else if (compare_fifo_push) begin
      pushed_q <= 1'b1;
      last_stamp_q <= compare_fifo_entry.stamp;
    end
  end

  // fifo_low as it reaches the lane's run clock enable
  localparam int unsigned STOP_LATENCY = fail_stop_latency(LINK_STAGES);

  if (STOP_LATENCY == 0) begin : g_stop_now
    assign stop_due = lane_wrap_fifo_low;
  end else begin : g_stop_delay
    logic [STOP_LATENCY-1:0] low_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_q <= '0;
      end else begin
        low_q <= STOP_LATENCY'({low_q, lane_wrap_fifo_low});
      end
    end

    assign stop_due = low_q[STOP_LATENCY-1];
  end

  // the fail FIFO proof assumes this stop latency
  lane_stops_after_fifo_low :
  assert property (@(posedge clk) disable iff (!rst_n) stop_due |-> !wrap_lane_run_en)
  else $error("run clock enable of the lane still high %0d clk after fifo_low", STOP_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) lane_collar_ce |-> wrap_lane_run_en)
  else $error("test operation outside a run cycle");

  assert property (@(posedge clk) disable iff (!rst_n) issue_lane_op.valid |-> issue_lane_busy)
  else $error("operation from an idle issue stage");

  // Concurrent reads, kept beside the same rules of gmb_issue_chk. The lane bench's stand-in
  // issue stage binds no issue checker, and gmb_issue_chk leaves out the cycles of a run clear
  // or an abort, which these check.
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_lane_op.cread |-> issue_lane_op.valid && issue_lane_op.write)
  else $error("concurrent read outside a write's run cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(op_read && issue_lane_op.cread))
  else $error("two reads in one run cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      issue_lane_op.cread |-> issue_lane_op.next_addr != issue_lane_op.addr)
  else $error("concurrent read at the write's address %0d", issue_lane_op.addr);

  assert property (@(posedge clk) disable iff (!rst_n) !TWO_PORT |-> !issue_lane_op.cread)
  else $error("concurrent read on a single-port macro");

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push |-> read_valid_q[PUSH_LAT-1] &&
      compare_fifo_entry.stamp == read_count_q[PUSH_LAT-1] + STAMP_W'(READ_LAT + COMPARE_LAT))
  else $error("fail entry stamp is not its issue run cycle + RL + 5");

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push |-> compare_fifo_entry.stamp == wrap_lane_run_count + 1'b1)
  else $error("fail entry pushed later than its stamp allows");

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push && pushed_q |-> compare_fifo_entry.stamp > last_stamp_q)
  else $error("fail entries pushed out of stamp order");

endmodule
