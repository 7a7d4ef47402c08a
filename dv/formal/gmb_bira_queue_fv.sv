module gmb_bira_queue_fv
  import gmb_pkg::*;
#(
    parameter int unsigned SPARE_ROWS = 1,
    parameter int unsigned SPARE_COLS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic run_en,
    input logic run_clear,
    input logic abort,
    input logic finish,
    input logic not_analysed,
    input logic fail_valid,
    input gmb_fail_t fail,
    input gmb_repair_t in_use
);

  // 16 rows x 8 bits, mux 1
  localparam int unsigned ROWS = 16;
  localparam int unsigned WIDTH = 8;
  localparam int unsigned QUEUE_DEPTH = 1 + SPARE_ROWS + SPARE_COLS;

  function automatic gmb_macro_cfg_t make_cfg();
    gmb_macro_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(ROWS);
    cfg.width = WIDTH_W'(WIDTH);
    cfg.spare_rows = SPARE_CNT_W'(SPARE_ROWS);
    cfg.spare_cols = SPARE_CNT_W'(SPARE_COLS);
    cfg.read_latency = RL_W'(1);
    return cfg;
  endfunction

  localparam gmb_macro_cfg_t CFG = make_cfg();

  gmb_bira_t result;

  gmb_bira #(
      .CFG(CFG)
  ) u_bira (
      .clk(clk),
      .rst_n(rst_n),
      .wrap_bira_run_en(run_en),
      .wrap_bira_run_clear(run_clear),
      .wrap_bira_abort(abort),
      .wrap_bira_finish(finish),
      .wrap_bira_not_analysed(not_analysed),
      .lane_bira_fail_valid(fail_valid),
      .lane_bira_fail(fail),
      .seg_bira_in_use(in_use),
      .bira_wrap_result(result)
  );

  gmb_reset_fv u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init ()
  );

  // environment: one failing read per run cycle at most, inside the macro, until the lane
  // finishes; spares in use name rows and bits of the macro
  logic finished_q;
  logic clear_q;
  logic not_analysed_q;

  // the not-analysed level moves only with START or in the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      not_analysed_q <= 1'b0;
    end else begin
      clear_q <= run_clear;
      not_analysed_q <= not_analysed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished_q <= 1'b0;
    end else if (run_clear || abort) begin
      finished_q <= 1'b0;
    end else if (finish) begin
      finished_q <= 1'b1;
    end
  end

  always_comb begin
    if (fail_valid) begin
      assume (run_en && !finished_q && !finish);
      assume (fail.row < ROW_W'(ROWS));
      assume (fail.fail_bits[WIDTH-1:0] != '0 && fail.fail_bits[DATA_W-1:WIDTH] == '0);
    end
    if (rst_n && !run_clear && !clear_q) begin
      assume (not_analysed == not_analysed_q);
    end
    if (run_clear) begin
      for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
        assume (in_use.row_addr[slot] < ROW_W'(ROWS));
        assume (in_use.col_addr[slot] < BIT_IDX_W'(WIDTH));
      end
    end
  end

  // the stage and the queue take every fail
  logic accept;
  logic accept_q;
  logic push;
  logic pop;
  logic flush;
  logic [7:0] count;
  logic [7:0] held_q;

  assign accept = u_bira.fail_accept;
  assign push = u_bira.push;
  assign pop = u_bira.loop_pop && u_bira.head_valid;
  assign flush = u_bira.clear || u_bira.loop_unrep || not_analysed;
  assign count = 8'(u_bira.queue_count);

  // fails accepted in the cycle before, so that a fail the stage drops or repeats shows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= accept;
    end
  end

  // fails pushed and not yet taken, so that a push the queue drops shows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (flush) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 8'(push) - 8'(pop);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (accept == (fail_valid && run_en && !flush));
      assert (u_bira.fail_valid_s1_q == accept_q);
      assert (push == (accept_q && !flush));
      assert (count == held_q);
      assert (held_q <= 8'(QUEUE_DEPTH));
      if (push && !pop) assert (held_q < 8'(QUEUE_DEPTH));
      if (u_bira.fail_valid_s1_q) assert (!result.done);
      if (result.not_analysed) begin
        assert (result.done && !result.repairable);
        assert (result.row_new == '0 && result.col_new == '0);
      end
    end
  end

  // reachable states
  always_comb begin
    if (rst_n) begin
      cover (push && !pop && count == 8'd2);
      cover (u_bira.loop_alloc && push);
    end
  end

endmodule
