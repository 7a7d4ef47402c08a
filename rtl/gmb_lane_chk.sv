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
    input logic lane_collar_we,
    input logic [DATA_W-1:0] lane_collar_inject,
    input gmb_ecc_mode_e ecc_mode,
    input logic compare_fifo_push,
    input gmb_fail_t compare_fifo_entry,
    input logic lane_wrap_fifo_low
    // verilator lint_on UNUSEDSIGNAL
);

  // a read issued in run cycle i pushes in run cycle i + T + 4, T = RL + 1 on an ecc entry
  localparam int unsigned TEST_LAT = cfg_test_latency(CFG);
  localparam int unsigned PUSH_LAT = TEST_LAT + COMPARE_LAT - 1;
  localparam bit TWO_PORT = cfg_two_port(CFG);
  localparam bit ECC = cfg_ecc(CFG);
  localparam int unsigned WIDTH = (CFG.width == '0) ? 1 : int'(CFG.width);
  localparam logic [DATA_W:0] DATA_ONE = 1;
  localparam logic [DATA_W-1:0] RAW_MASK = DATA_W'((DATA_ONE << WIDTH) - 1'b1);
  localparam logic [DATA_W-1:0] CODED_MASK = DATA_W'((DATA_ONE << CFG.data_width) - 1'b1);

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
      compare_fifo_entry.stamp == read_count_q[PUSH_LAT-1] + STAMP_W'(TEST_LAT + COMPARE_LAT))
  else $error("fail entry stamp is not its issue run cycle + T + 5");

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push |-> compare_fifo_entry.stamp == wrap_lane_run_count + 1'b1)
  else $error("fail entry pushed later than its stamp allows");

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push && pushed_q |-> compare_fifo_entry.stamp > last_stamp_q)
  else $error("fail entries pushed out of stamp order");

  // ecc entries: the entry rule of each mode
  assert property (@(posedge clk) disable iff (!rst_n) !ECC |-> ecc_mode == ECC_RAW)
  else $error("ecc mode %0d on an entry without ecc", ecc_mode);

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push && ecc_mode == ECC_RAW |->
      !compare_fifo_entry.info && compare_fifo_entry.ecc_class == CLASS_NONE &&
      compare_fifo_entry.syndrome == '0 && compare_fifo_entry.fail_bits != '0)
  else $error("raw-mode entry with a code field or no failing bit");

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push && compare_fifo_entry.info |->
      ecc_mode == ECC_THROUGH && compare_fifo_entry.ecc_class == CLASS_CORRECTED &&
      compare_fifo_entry.fail_bits == '0)
  else $error("info entry outside a corrected read of through mode");

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push && ecc_mode == ECC_THROUGH |->
      compare_fifo_entry.syndrome != '0 || compare_fifo_entry.fail_bits != '0)
  else $error("through-mode entry of a clean read");

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push && ecc_mode == ECC_INJECT1 |->
      compare_fifo_entry.ecc_class != CLASS_CORRECTED || compare_fifo_entry.fail_bits != '0)
  else $error("single-injection entry of a read corrected to its data");

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push && ecc_mode == ECC_INJECT2 |->
      compare_fifo_entry.ecc_class != CLASS_UNCORRECTABLE)
  else $error("double-injection entry of an uncorrectable read");

  assert property (@(posedge clk) disable iff (!rst_n)
      compare_fifo_push && ecc_mode != ECC_RAW |-> (compare_fifo_entry.fail_bits & ~CODED_MASK) == '0)
  else $error("coded entry with failing bits above the data bits");

  // injected bits: none outside the injection modes, p and (p + 1) mod W within W bits
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ecc_mode inside {ECC_INJECT1, ECC_INJECT2}) |-> lane_collar_inject == '0)
  else $error("injected bits %h outside the injection modes", lane_collar_inject);

  assert property (@(posedge clk) disable iff (!rst_n)
      lane_collar_ce && lane_collar_we && ecc_mode inside {ECC_INJECT1, ECC_INJECT2} |->
      (lane_collar_inject & ~RAW_MASK) == '0 && lane_collar_inject[issue_lane_op.walk] &&
      $countones(
      lane_collar_inject
  ) == ((ecc_mode == ECC_INJECT1) ? 1 : 2))
  else $error("injected bits %h for walking position %0d", lane_collar_inject, issue_lane_op.walk);

endmodule
