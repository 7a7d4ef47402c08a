module gmb_bira
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    input logic rst_n,

    input logic wrap_bira_run_en,
    input logic wrap_bira_run_clear,
    input logic wrap_bira_abort,
    input logic wrap_bira_finish,
    input logic wrap_bira_not_analysed,

    input logic lane_bira_fail_valid,
    input gmb_fail_t lane_bira_fail,

    input  gmb_repair_t seg_bira_in_use,
    output gmb_bira_t   bira_wrap_result
);

  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);
  localparam int unsigned WIDTH = (CFG.width == '0) ? 1 : int'(CFG.width);
  localparam int unsigned ROW_BITS = clog2_min1(cfg_rows(CFG));
  // Once its must-repair rows and columns are taken, a repairable macro has at most
  // spare_rows x (1 + spare_cols) failing rows of at most spare_cols bits each. Without
  // spare rows the table still keeps spare_cols rows, so that the last fails need not wait
  // for their columns.
  localparam int unsigned ENTRIES = (SPARE_ROWS == 0) ? SPARE_COLS : SPARE_ROWS * (1 + SPARE_COLS);
  localparam int unsigned ENTRY_N = (ENTRIES == 0) ? 1 : ENTRIES;
  localparam int unsigned COLUMN_N = (ENTRIES * SPARE_COLS == 0) ? 1 : ENTRIES * SPARE_COLS;
  // Only a clk cycle with an allocation keeps the head, and there are at most
  // spare_rows + spare_cols allocations in a run, so the queue holds at most one fail more
  // than that. The fail stage in front passes at most one fail per cycle, so the bound holds.
  localparam int unsigned QUEUE_DEPTH = 1 + SPARE_ROWS + SPARE_COLS;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [SPARE_MAX-1:0] ROW_SLOTS = SPARE_MAX'((1 << SPARE_ROWS) - 1);
  localparam logic [SPARE_MAX-1:0] COL_SLOTS = SPARE_MAX'((1 << SPARE_COLS) - 1);

  typedef struct packed {
    logic [ROW_BITS-1:0] row;
    logic row_used;
    logic col_used;
    logic more;
    logic [1:0] bit_valid;
    logic [1:0][BIT_IDX_W-1:0] bit_idx;
  } fail_t;

  logic clear;
  logic flush;
  logic fail_accept;
  logic push;
  logic finish_seen_q;
  logic finish_any;
  logic verdict_start;
  logic search_start;
  logic not_analysed_s1_q;

  logic [SPARE_MAX-1:0] used_row_en_q;
  logic [SPARE_MAX-1:0][ROW_W-1:0] used_row_addr_q;
  logic [SPARE_MAX-1:0] used_col_en_q;
  logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] used_col_addr_q;
  logic [WIDTH-1:0] used_col_mask_q;
  logic [SPARE_MAX-1:0] row_free;
  logic [SPARE_MAX-1:0] col_free;
  logic [SPARE_MAX-1:0] start_row_free;
  logic [SPARE_MAX-1:0] start_col_free;
  logic [SPARE_MAX-1:0] start_row_en;
  logic [SPARE_MAX-1:0] start_col_en;
  logic [WIDTH-1:0] start_col_mask;
  gmb_repair_t used;

  fail_t fail_encoded;
  fail_t fail_s1_q;
  logic fail_valid_s1_q;
  fail_t head;
  fail_t head_next;
  logic head_valid;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  logic loop_pop;
  logic loop_alloc;
  logic loop_unrep;
  logic [SPARE_MAX-1:0] loop_row_en;
  logic [SPARE_MAX-1:0][ROW_BITS-1:0] loop_row_addr;
  logic [SPARE_MAX-1:0] loop_col_en;
  logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] loop_col_addr;
  logic [ENTRY_N-1:0] entry_live;
  logic [ENTRY_N-1:0] entry_must;
  logic [ENTRY_N-1:0] entry_no_row;
  logic [ENTRY_N-1:0][ROW_BITS-1:0] entry_row;
  logic [ENTRY_N-1:0][COLUMN_N-1:0] entry_cols;
  logic [COLUMN_N-1:0][BIT_IDX_W-1:0] column;

  logic search_valid;
  logic search_repairable;
  logic [SPARE_MAX-1:0] search_row_en;
  logic [SPARE_MAX-1:0][ROW_BITS-1:0] search_row_addr;
  logic [SPARE_MAX-1:0] search_col_en;
  logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] search_col_addr;

  gmb_bira_t result_q;
  gmb_bira_t result_next;
  logic fail_unused;

  assign clear = wrap_bira_run_clear || wrap_bira_abort;

  // spares in use at START; slots above the macro's spares do not exist
  always_comb begin
    start_row_en   = ROW_SLOTS & seg_bira_in_use.row_en;
    start_col_en   = COL_SLOTS & seg_bira_in_use.col_en;
    start_col_mask = '0;
    for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
      for (int unsigned index = 0; index < WIDTH; index++) begin
        if (start_col_en[slot] && (seg_bira_in_use.col_addr[slot] == BIT_IDX_W'(index))) begin
          start_col_mask[index] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_row_en_q   <= '0;
      used_col_en_q   <= '0;
      used_col_mask_q <= '0;
    end else if (wrap_bira_run_clear) begin
      used_row_en_q   <= start_row_en;
      used_col_en_q   <= start_col_en;
      used_col_mask_q <= start_col_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (wrap_bira_run_clear) begin
      used_row_addr_q <= seg_bira_in_use.row_addr;
      used_col_addr_q <= seg_bira_in_use.col_addr;
    end
  end

  assign row_free = ROW_SLOTS & ~used_row_en_q;
  assign col_free = COL_SLOTS & ~used_col_en_q;

  // the free spares from the cycle after a clear on, which the loop loads at the clear
  assign start_row_free = wrap_bira_run_clear ? (ROW_SLOTS & ~start_row_en) : row_free;
  assign start_col_free = wrap_bira_run_clear ? (COL_SLOTS & ~start_col_en) : col_free;

  always_comb begin
    used = '0;
    used.row_en = used_row_en_q;
    used.col_en = used_col_en_q;
    for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
      if (used_row_en_q[slot]) begin
        used.row_addr[slot] = used_row_addr_q[slot];
      end
      if (used_col_en_q[slot]) begin
        used.col_addr[slot] = used_col_addr_q[slot];
      end
    end
  end

  // fail input, one per run cycle at most, and none in a run that is not analysed
  assign flush = clear || loop_unrep || wrap_bira_not_analysed;
  assign fail_accept = lane_bira_fail_valid && wrap_bira_run_en && !flush;

  gmb_bira_encode #(
      .WIDTH(WIDTH)
  ) u_encode (
      .fail_row(lane_bira_fail.row),
      .fail_bits(lane_bira_fail.fail_bits[WIDTH-1:0]),
      .used_col_mask(used_col_mask_q),
      .used_row_en(used_row_en_q),
      .used_row_addr(used_row_addr_q),
      .encode_row_used(fail_encoded.row_used),
      .encode_col_used(fail_encoded.col_used),
      .encode_more(fail_encoded.more),
      .encode_bit_valid(fail_encoded.bit_valid),
      .encode_bit_idx(fail_encoded.bit_idx)
  );

  assign fail_encoded.row = lane_bira_fail.row[ROW_BITS-1:0];

  // The reduced fail is registered ahead of the queue, so that the lane's compare and the
  // encoder do not reach the head select and the loop's next-head matches in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid_s1_q <= 1'b0;
    end else begin
      fail_valid_s1_q <= fail_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (fail_accept) begin
      fail_s1_q <= fail_encoded;
    end
  end

  assign push = fail_valid_s1_q && !flush;

  gmb_bira_queue #(
      .DEPTH  (QUEUE_DEPTH),
      .ENTRY_W($bits(fail_t))
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .queue_flush(flush),
      .queue_push(push),
      .queue_push_entry(fail_s1_q),
      .queue_pop(loop_pop),
      .queue_head_valid(head_valid),
      .queue_head(head),
      .queue_head_next(head_next),
      .queue_count(queue_count)
  );

  // must-repair and the failing row table
  gmb_bira_loop #(
      .SPARE_COLS(SPARE_COLS),
      .ROW_BITS(ROW_BITS),
      .ENTRIES(ENTRIES),
      .ENTRY_N(ENTRY_N),
      .COLUMN_N(COLUMN_N)
  ) u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .bira_loop_clear(clear),
      .bira_loop_idle_en(!finish_any),
      .bira_loop_start_row_free(start_row_free),
      .bira_loop_start_col_free(start_col_free),
      .queue_loop_valid(head_valid),
      .queue_loop_row(head.row),
      .queue_loop_row_used(head.row_used),
      .queue_loop_col_used(head.col_used),
      .queue_loop_more(head.more),
      .queue_loop_bit_valid(head.bit_valid),
      .queue_loop_bit_idx(head.bit_idx),
      .queue_loop_next_row(head_next.row),
      .queue_loop_next_bit_idx(head_next.bit_idx),
      .loop_queue_pop(loop_pop),
      .loop_bira_alloc(loop_alloc),
      .loop_bira_unrep(loop_unrep),
      .loop_search_row_en(loop_row_en),
      .loop_search_row_addr(loop_row_addr),
      .loop_search_col_en(loop_col_en),
      .loop_search_col_addr(loop_col_addr),
      .loop_search_entry_live(entry_live),
      .loop_search_entry_must(entry_must),
      .loop_search_entry_no_row(entry_no_row),
      .loop_search_entry_row(entry_row),
      .loop_search_entry_cols(entry_cols),
      .loop_search_column(column)
  );

  // The run clock stops at the end of the run, so the search runs on clk alone. After the
  // finish the loop only takes what is still staged or queued, and the table then holds still.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_seen_q <= 1'b0;
    end else if (clear) begin
      finish_seen_q <= 1'b0;
    end else if (wrap_bira_finish) begin
      finish_seen_q <= 1'b1;
    end
  end

  assign finish_any = finish_seen_q || wrap_bira_finish;
  assign verdict_start = finish_any && !clear && !result_q.done &&
      (loop_unrep || (!head_valid && !fail_valid_s1_q && !fail_accept));
  assign search_start = verdict_start && !wrap_bira_not_analysed;

  // A run that is not analysed skips the search, and its verdict is registered in step with
  // the search's first stage, so done comes as for a run without a fail.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      not_analysed_s1_q <= 1'b0;
    end else if (clear) begin
      not_analysed_s1_q <= 1'b0;
    end else begin
      not_analysed_s1_q <= verdict_start && wrap_bira_not_analysed;
    end
  end

  gmb_bira_search #(
      .SPARE_ROWS(SPARE_ROWS),
      .ROW_BITS(ROW_BITS),
      .ENTRY_N(ENTRY_N),
      .COLUMN_N(COLUMN_N)
  ) u_search (
      .clk(clk),
      .rst_n(rst_n),
      .bira_search_clear(clear),
      .bira_search_start(search_start),
      .bira_search_unrep(loop_unrep),
      .bira_search_row_free(row_free),
      .bira_search_col_free(col_free),
      .loop_search_row_en(loop_row_en),
      .loop_search_col_en(loop_col_en),
      .loop_search_entry_live(entry_live),
      .loop_search_entry_must(entry_must),
      .loop_search_entry_no_row(entry_no_row),
      .loop_search_entry_row(entry_row),
      .loop_search_entry_cols(entry_cols),
      .loop_search_column(column),
      .search_bira_valid(search_valid),
      .search_bira_repairable(search_repairable),
      .search_bira_row_en(search_row_en),
      .search_bira_row_addr(search_row_addr),
      .search_bira_col_en(search_col_en),
      .search_bira_col_addr(search_col_addr)
  );

  // result: the spares in use at START and the new ones
  always_comb begin
    result_next = '0;
    result_next.done = 1'b1;
    result_next.not_analysed = not_analysed_s1_q;
    result_next.alloc = used;
    if (search_valid && search_repairable) begin
      result_next.repairable = 1'b1;
      result_next.row_new = loop_row_en | search_row_en;
      result_next.col_new = loop_col_en | search_col_en;
      for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
        if (loop_row_en[slot]) begin
          result_next.alloc.row_addr[slot] = ROW_W'(loop_row_addr[slot]);
        end else if (search_row_en[slot]) begin
          result_next.alloc.row_addr[slot] = ROW_W'(search_row_addr[slot]);
        end
        if (loop_col_en[slot]) begin
          result_next.alloc.col_addr[slot] = loop_col_addr[slot];
        end else if (search_col_en[slot]) begin
          result_next.alloc.col_addr[slot] = search_col_addr[slot];
        end
      end
      result_next.alloc.row_en = used.row_en | result_next.row_new;
      result_next.alloc.col_en = used.col_en | result_next.col_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (clear) begin
      result_q <= '0;
    end else if ((search_valid || not_analysed_s1_q) && !result_q.done) begin
      result_q <= result_next;
    end
  end

  assign bira_wrap_result = result_q;

  assign fail_unused = ^{
      lane_bira_fail.info,
      lane_bira_fail.ecc_class,
      lane_bira_fail.syndrome,
      lane_bira_fail.concurrent,
      lane_bira_fail.stamp,
      lane_bira_fail.addr,
      lane_bira_fail.row,
      lane_bira_fail.col,
      lane_bira_fail.elem,
      lane_bira_fail.op,
      lane_bira_fail.bg,
      lane_bira_fail.walk,
      lane_bira_fail.fail_bits,
      queue_count,
      loop_alloc,
      head_next
  };

endmodule
