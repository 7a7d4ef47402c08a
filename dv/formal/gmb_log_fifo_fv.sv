module gmb_log_fifo_fv
  import gmb_pkg::*;
#(
    parameter int unsigned LOG_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic claim,
    input gmb_log_t entry,
    input logic pop,
    input logic watch_pick
);

  localparam int unsigned COUNT_W = $clog2(LOG_DEPTH + 2);

  logic full;
  logic write_q;
  gmb_log_head_t head;

  gmb_log_fifo #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .merge_fifo_claim(claim),
      .fifo_merge_full(full),
      .merge_fifo_write(write_q),
      .merge_fifo_entry(entry),
      .access_fifo_pop(pop),
      .fifo_access_head(head)
  );

  // environment: the merge claims a free entry and writes it in the next cycle, and the
  // access side pops a valid head
  gmb_reset_fv u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= claim;
    end
  end

  always_comb begin
    if (claim) assume (!full);
    if (pop) assume (head.valid);
  end

  // entries written and not yet popped
  logic [COUNT_W-1:0] level_q;
  logic [1:0] gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      gap_q   <= '0;
    end else begin
      level_q <= level_q + COUNT_W'(write_q) - COUNT_W'(pop);
      gap_q   <= level_q != '0 && !head.valid ? gap_q + 1'b1 : '0;
    end
  end

  // one entry, chosen by the solver at its write, followed to its pop
  logic watching_q;
  logic watch_done_q;
  logic [COUNT_W-1:0] ahead_q;
  gmb_log_t watch_entry_q;
  logic watch_start;
  logic watch_out;

  assign watch_start = write_q && watch_pick && !watching_q && !watch_done_q;
  assign watch_out   = watching_q && pop && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
      watch_done_q <= 1'b0;
      ahead_q <= '0;
      watch_entry_q <= '0;
    end else if (watch_start) begin
      watching_q <= 1'b1;
      ahead_q <= level_q - COUNT_W'(pop);
      watch_entry_q <= entry;
    end else if (watch_out) begin
      watching_q   <= 1'b0;
      watch_done_q <= 1'b1;
    end else if (watching_q && pop) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // a claimed entry always finds room
      if (write_q && !pop) assert (level_q < COUNT_W'(LOG_DEPTH));
      assert (head.level == LOG_LEVEL_W'(level_q));
      if (head.valid) assert (level_q != '0);
      // the head is refilled in the cycle after a pop at the latest
      assert (gap_q <= 2'd1);
      if (watching_q) assert (ahead_q < level_q);
      if (watch_out) assert (head.entry == watch_entry_q);
    end
  end

  // Induction helpers. They read the FIFO's own registers and its RAM array, so that
  // k-induction closes without a proof engine having to find the same invariants.
  localparam int unsigned PTR_W = clog2_min1(LOG_DEPTH);

  logic [  PTR_W:0] watch_slot_sum;
  logic [PTR_W-1:0] watch_slot;

  assign watch_slot_sum = (PTR_W + 1)'(u_fifo.read_ptr_q) + (PTR_W + 1)'(ahead_q);
  assign watch_slot = watch_slot_sum >= (PTR_W + 1)'(LOG_DEPTH) ?
      PTR_W'(watch_slot_sum - (PTR_W + 1)'(LOG_DEPTH)) : PTR_W'(watch_slot_sum);

  always_comb begin
    if (rst_n) begin
      assert (COUNT_W'(u_fifo.level_q) == level_q);
      assert (level_q + COUNT_W'(write_q) <= COUNT_W'(LOG_DEPTH));
      assert (COUNT_W'(u_fifo.reserved_q) == level_q + COUNT_W'(write_q));
      assert (u_fifo.full_q == (level_q + COUNT_W'(write_q) == COUNT_W'(LOG_DEPTH)));
      assert (int'(u_fifo.read_ptr_q) < LOG_DEPTH && int'(u_fifo.write_ptr_q) < LOG_DEPTH);
      assert ((int'(u_fifo.read_ptr_q) + int'(level_q)) % LOG_DEPTH == int'(u_fifo.write_ptr_q));
      assert (!(u_fifo.fetch_q && u_fifo.head_valid_q));
      if (u_fifo.fetch_q) assert (level_q != '0);
      if (level_q != '0) assert (u_fifo.head_valid_q || u_fifo.fetch_q);
      if (u_fifo.fetch_q)
        assert (u_fifo.u_ram.read_data == u_fifo.u_ram.g_array.mem_array[u_fifo.read_ptr_q]);
      if (u_fifo.head_valid_q)
        assert (u_fifo.head_q == u_fifo.u_ram.g_array.mem_array[u_fifo.read_ptr_q]);
      if (watching_q) assert (u_fifo.u_ram.g_array.mem_array[watch_slot] == watch_entry_q);
    end
  end

  // reachable states
  always_comb begin
    if (rst_n) begin
      cover (full && level_q == COUNT_W'(LOG_DEPTH) && head.valid);
      cover (watch_out && level_q == COUNT_W'(LOG_DEPTH));
      cover (watch_start && ahead_q == '0 && level_q == COUNT_W'(LOG_DEPTH - 1));
    end
  end

endmodule
