module gmb_fail_pool
  import gmb_pkg::*;
#(
    parameter logic [LANES_PER_CTRL-1:0] LANE_USED = '0,
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic sched_pool_clear,
    input logic sched_pool_clear_next,
    input logic [LANES_PER_CTRL-1:0] wrap_pool_busy,
    input logic [LANES_PER_CTRL-1:0] wrap_pool_want,
    input logic [LANES_PER_CTRL-1:0] wrap_pool_release,
    input logic [LANES_PER_CTRL-1:0] wrap_pool_fail_valid,
    // lanes past the controller's own macros are tied off and leave these unread
    /* verilator lint_off UNUSEDSIGNAL */
    input gmb_fail_t [LANES_PER_CTRL-1:0] wrap_pool_fail,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LANES_PER_CTRL-1:0] slots_pool_push,
    input logic [LANES_PER_CTRL-1:0] slots_pool_pop,
    output logic [LANES_PER_CTRL-1:0] pool_slots_held,
    output logic [LANES_PER_CTRL-1:0] pool_slots_filled,
    output gmb_fail_t pool_slots_head,
    output logic [LANES_PER_CTRL-1:0] pool_wrap_grant,
    output logic [LANES_PER_CTRL-1:0] pool_wrap_wait
);

  localparam int unsigned PTR_W = clog2_min1(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  logic clear_q;
  logic [LANES_PER_CTRL-1:0] holder_q;
  logic [LANES_PER_CTRL-1:0] grant_pick;
  logic [LANES_PER_CTRL-1:0] grant_q;
  logic [LANES_PER_CTRL-1:0] want_lanes;
  logic [LANES_PER_CTRL-1:0] busy_lanes;
  logic other_wants;
  logic [LANES_PER_CTRL-1:0] wait_q;
  logic release_take;
  logic push;
  logic pop;
  logic store;
  gmb_fail_t push_entry;
  gmb_fail_t [(2**PTR_W)-1:0] entry_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;

  // own copy of the log clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= sched_pool_clear_next;
    end
  end

  // holder, lowest wanting lane when the pool is free, else the lowest busy lane
  assign want_lanes = wrap_pool_want & LANE_USED;
  assign busy_lanes = wrap_pool_busy & LANE_USED;

  always_comb begin
    grant_pick = '0;
    if ((holder_q == '0) && !clear_q) begin
      for (int lane = LANES_PER_CTRL - 1; lane >= 0; lane--) begin
        if (busy_lanes[lane]) begin
          grant_pick = '0;
          grant_pick[lane] = 1'b1;
        end
      end
      if (want_lanes != '0) begin
        grant_pick = '0;
        for (int lane = LANES_PER_CTRL - 1; lane >= 0; lane--) begin
          if (want_lanes[lane]) begin
            grant_pick = '0;
            grant_pick[lane] = 1'b1;
          end
        end
      end
    end
  end

  // The holder is told while another lane wants the pool, so that it gives the pool back
  // once it is idle. The word follows the grant down the same stages, so a holder never
  // sees the wait of an earlier holding after its grant.
  assign other_wants  = (want_lanes & ~holder_q) != '0;

  // A release is taken from the holder only. One from an earlier run arrives before that
  // lane's busy of the next run, so it never meets a holder it does not belong to.
  assign release_take = |(wrap_pool_release & holder_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_q <= '0;
      grant_q  <= '0;
      wait_q   <= '0;
    end else if (clear_q) begin
      holder_q <= '0;
      grant_q  <= '0;
      wait_q   <= '0;
    end else begin
      grant_q <= grant_pick;
      wait_q  <= other_wants ? holder_q : '0;
      if (release_take) begin
        holder_q <= '0;
      end else if (holder_q == '0) begin
        holder_q <= grant_pick;
      end
    end
  end

  // A grant that meets the clear would come on top of the own credits the wrapper takes
  // at run_clear, so it is dropped like a credit.
  assign pool_wrap_grant = sched_pool_clear ? '0 : grant_q;
  assign pool_wrap_wait = sched_pool_clear ? '0 : wait_q;

  // fifo of the holder's entries beyond its two slots
  assign push = |(slots_pool_push & holder_q) && !clear_q;
  assign pop = |(slots_pool_pop & holder_q) && !clear_q;

  always_comb begin
    push_entry = '0;
    for (int lane = 0; lane < LANES_PER_CTRL; lane++) begin
      if (LANE_USED[lane] && holder_q[lane]) begin
        push_entry |= wrap_pool_fail[lane];
      end
    end
  end

  // Every fail of the holder's link is stored behind the last entry, and only the push,
  // which arrives late from the merge's pop, moves the write pointer over it. A full pool
  // takes a fail only in a cycle that pops its head (the wrapper's credits), so the entry
  // under the write pointer is never a live one.
  assign store = |(wrap_pool_fail_valid & holder_q) && !clear_q;

  always_ff @(posedge clk) begin
    if (store) begin
      entry_q[write_ptr_q] <= push_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear_q) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PTR_LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PTR_LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign pool_slots_held   = holder_q;
  assign pool_slots_filled = (count_q != '0) ? holder_q : '0;
  assign pool_slots_head   = entry_q[read_ptr_q];

endmodule
