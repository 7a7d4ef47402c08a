module gmb_fail_fifo_fv
  import gmb_pkg::*;
#(
    parameter int unsigned LINK_STAGES = 1,
    // the lane's sizes for this link depth
    parameter int unsigned DEPTH = fail_stop_latency(LINK_STAGES) + 3,
    parameter int unsigned LOW_MARGIN = fail_stop_latency(LINK_STAGES) + 1,
    // clk cycles from fifo_low to the lane's run clock enable, checked by gmb_lane_chk
    parameter int unsigned STOP_LATENCY = fail_stop_latency(LINK_STAGES),
    // a full log: the wrapper pops only against the credits it holds, and none returns
    parameter bit FULL_LOG = 1'b0,
    // an ecc entry of 8 data bits, 13 raw bits, whose entries carry class, syndrome and info
    parameter bit ECC = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic run_en,
    input logic compare_push,
    input gmb_fail_t compare_entry,
    input logic pop,
    input logic watch_pick
);

  localparam int unsigned WIDTH = ECC ? 13 : 8;

  // 6 rows x mux 2, 8 bits wide, or 13 raw bits of 8 data bits
  function automatic gmb_macro_cfg_t make_cfg();
    gmb_macro_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(12);
    cfg.width = WIDTH_W'(WIDTH);
    cfg.data_width = WIDTH_W'(ECC ? 8 : 0);
    cfg.col_mux_log2 = COL_MUX_LOG2_W'(1);
    cfg.read_latency = RL_W'(1);
    return cfg;
  endfunction

  localparam gmb_macro_cfg_t CFG = make_cfg();
  localparam int unsigned COUNT_W = $clog2(DEPTH + 2);

  gmb_fail_t head;
  logic empty;
  logic low;

  gmb_fail_fifo #(
      .CFG(CFG),
      .DEPTH(DEPTH),
      .LOW_MARGIN(LOW_MARGIN)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .lane_fifo_flush(flush),
      .lane_fifo_run_en(run_en),
      .compare_fifo_push(compare_push),
      .compare_fifo_entry(compare_entry),
      .wrap_fifo_pop(pop),
      .fifo_wrap_head(head),
      .fifo_wrap_empty(empty),
      .fifo_wrap_low(low)
  );

  gmb_reset_fv u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init ()
  );

  // stop path: fifo_low seen by the scheduler stops the run clock of the lane
  logic stop;

  if (STOP_LATENCY == 0) begin : g_stop_now
    assign stop = low;
  end else begin : g_stop_delay
    logic [STOP_LATENCY-1:0] low_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_q <= '0;
      end else begin
        low_q[0] <= low;
        for (int unsigned stage = 1; stage < STOP_LATENCY; stage++) begin
          low_q[stage] <= low_q[stage-1];
        end
      end
    end

    assign stop = low_q[STOP_LATENCY-1];
  end

  // credits of the pool holder, spent and never returned while the log is full
  localparam int unsigned CREDIT_W = $clog2(fail_round_trip(LINK_STAGES) + 1);

  logic [CREDIT_W-1:0] credit_q;
  logic low_prev_q;
  logic spent_prev_q;

  // environment: the compare pushes in-range entries in run cycles, the wrapper pops a
  // non-empty FIFO
  logic [COUNT_W-1:0] count_q;

  always_comb begin
    if (stop) assume (!run_en);
    if (compare_push) begin
      assume (run_en);
      assume (compare_entry.fail_bits[DATA_W-1:WIDTH] == '0);
      assume (compare_entry.addr < ADDR_W'(12) && compare_entry.row < ROW_W'(6));
      assume (compare_entry.col < COL_W'(2) && compare_entry.walk < WALK_W'(WIDTH));
      // the compare of an entry without ecc leaves the code fields 0
      if (!ECC) begin
        assume (!compare_entry.info && compare_entry.ecc_class == CLASS_NONE);
        assume (compare_entry.syndrome == '0);
      end
      // the single-port lane under proof never issues a concurrent read
      assume (!compare_entry.concurrent);
    end
    if (pop) assume (count_q != '0);
    if (pop && FULL_LOG) assume (credit_q != '0);
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(fail_round_trip(LINK_STAGES));
      low_prev_q <= 1'b0;
      spent_prev_q <= 1'b0;
    end else begin
      if (pop && !flush && credit_q != '0) begin
        credit_q <= credit_q - 1'b1;
      end
      low_prev_q   <= low && !flush;
      spent_prev_q <= credit_q == '0;
    end
  end

  // entries held, from the ports alone
  logic push;
  logic take;

  assign push = compare_push && run_en && !flush;
  assign take = pop && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(take);
    end
  end

  // one entry, chosen by the solver at its push, followed to its pop
  logic watching_q;
  logic watch_done_q;
  logic [COUNT_W-1:0] ahead_q;
  gmb_fail_t watch_entry_q;
  logic watch_start;
  logic watch_out;

  assign watch_start = push && watch_pick && !watching_q && !watch_done_q;
  assign watch_out   = watching_q && take && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
      watch_done_q <= 1'b0;
      ahead_q <= '0;
      watch_entry_q <= '0;
    end else if (flush) begin
      watching_q <= 1'b0;
    end else if (watch_start) begin
      watching_q <= 1'b1;
      ahead_q <= count_q - COUNT_W'(take);
      watch_entry_q <= compare_entry;
    end else if (watch_out) begin
      watching_q   <= 1'b0;
      watch_done_q <= 1'b1;
    end else if (watching_q && take) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // the run clock stops before the FIFO fills, so no push is dropped
      if (push) assert (count_q < COUNT_W'(DEPTH));
      assert (count_q <= COUNT_W'(DEPTH));
      assert (empty == (count_q == '0));
      // the watched entry leaves in its turn, unchanged
      if (watching_q) assert (ahead_q < count_q);
      if (watch_out) assert (head == watch_entry_q);
      // with a full log and every credit spent, fifo_low stays up and the run stays stopped
      if (FULL_LOG && spent_prev_q && low_prev_q) assert (low);
    end
  end

  // Induction helpers. They read the FIFO's own registers, so that k-induction closes
  // without a proof engine having to find the same invariants.
  localparam int unsigned LOW_LEVEL = DEPTH - LOW_MARGIN;
  localparam int unsigned PTR_W = clog2_min1(DEPTH);

  logic [  PTR_W:0] watch_slot_sum;
  logic [PTR_W-1:0] watch_slot;

  assign watch_slot_sum = (PTR_W + 1)'(u_fifo.rd_ptr_q) + (PTR_W + 1)'(ahead_q);
  assign watch_slot = watch_slot_sum >= (PTR_W + 1)'(DEPTH) ?
      PTR_W'(watch_slot_sum - (PTR_W + 1)'(DEPTH)) : PTR_W'(watch_slot_sum);

  always_comb begin
    if (rst_n) begin
      assert (COUNT_W'(u_fifo.count_q) == count_q);
      assert (u_fifo.low_q == (count_q >= COUNT_W'(LOW_LEVEL)));
      assert (int'(u_fifo.rd_ptr_q) < DEPTH && int'(u_fifo.wr_ptr_q) < DEPTH);
      assert ((int'(u_fifo.rd_ptr_q) + int'(count_q)) % DEPTH == int'(u_fifo.wr_ptr_q));
      assert (count_q <= COUNT_W'(LOW_LEVEL + STOP_LATENCY));
      if (watching_q) begin
        assert (u_fifo.entry_q[watch_slot].stamp == watch_entry_q.stamp);
        assert (ADDR_W'(u_fifo.entry_q[watch_slot].addr) == watch_entry_q.addr);
        assert (ROW_W'(u_fifo.entry_q[watch_slot].row) == watch_entry_q.row);
        assert (COL_W'(u_fifo.entry_q[watch_slot].col) == watch_entry_q.col);
        assert (u_fifo.entry_q[watch_slot].elem == watch_entry_q.elem);
        assert (u_fifo.entry_q[watch_slot].op == watch_entry_q.op);
        assert (u_fifo.entry_q[watch_slot].bg == watch_entry_q.bg);
        assert (WALK_W'(u_fifo.entry_q[watch_slot].walk) == watch_entry_q.walk);
        assert (DATA_W'(u_fifo.entry_q[watch_slot].fail_bits) == watch_entry_q.fail_bits);
        assert (!u_fifo.entry_q[watch_slot].concurrent && !watch_entry_q.concurrent);
      end
    end
  end

  // code fields of the watched entry: stored on an ecc entry, 0 otherwise
  if (ECC) begin : g_code_helper
    always_comb begin
      if (rst_n && watching_q) begin
        assert (u_fifo.entry_q[watch_slot].code == {
          watch_entry_q.info, watch_entry_q.ecc_class, watch_entry_q.syndrome
        });
      end
    end
  end else begin : g_no_code_helper
    always_comb begin
      if (rst_n && watching_q) begin
        assert (!watch_entry_q.info && watch_entry_q.ecc_class == CLASS_NONE);
        assert (watch_entry_q.syndrome == '0);
      end
    end
  end

  if (STOP_LATENCY > 0) begin : g_stop_helper
    always_comb begin
      for (int unsigned stage = 0; stage < STOP_LATENCY; stage++) begin
        if (rst_n && !g_stop_delay.low_q[stage]) begin
          assert (count_q <= COUNT_W'(LOW_LEVEL + stage));
        end
      end
    end
  end

  // reachable states
  always_comb begin
    cover (rst_n && stop && count_q == COUNT_W'(DEPTH - 1) && compare_push == 1'b0);
    cover (rst_n && watch_out && watch_entry_q.fail_bits != '0 && ahead_q == '0 &&
           count_q == COUNT_W'(DEPTH - 1));
    cover (rst_n && push && count_q == COUNT_W'(DEPTH - 2));
    cover (rst_n && watching_q && ahead_q == COUNT_W'(DEPTH - 2));
    cover (rst_n && low && !stop && push);
  end

endmodule
