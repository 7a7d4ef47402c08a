module gmb_bira_search
  import gmb_pkg::*;
#(
    parameter int unsigned SPARE_ROWS = 1,
    parameter int unsigned ROW_BITS = ROW_W,
    parameter int unsigned ENTRY_N = 1,
    parameter int unsigned COLUMN_N = 1
) (
    input logic clk,
    input logic rst_n,

    input logic bira_search_clear,
    input logic bira_search_start,
    input logic bira_search_unrep,

    input logic [SPARE_MAX-1:0] bira_search_row_free,
    input logic [SPARE_MAX-1:0] bira_search_col_free,
    input logic [SPARE_MAX-1:0] loop_search_row_en,
    input logic [SPARE_MAX-1:0] loop_search_col_en,
    input logic [ENTRY_N-1:0] loop_search_entry_live,
    input logic [ENTRY_N-1:0] loop_search_entry_must,
    input logic [ENTRY_N-1:0] loop_search_entry_no_row,
    input logic [ENTRY_N-1:0][ROW_BITS-1:0] loop_search_entry_row,
    input logic [ENTRY_N-1:0][COLUMN_N-1:0] loop_search_entry_cols,
    input logic [COLUMN_N-1:0][BIT_IDX_W-1:0] loop_search_column,

    output logic search_bira_valid,
    output logic search_bira_repairable,
    output logic [SPARE_MAX-1:0] search_bira_row_en,
    output logic [SPARE_MAX-1:0][ROW_BITS-1:0] search_bira_row_addr,
    output logic [SPARE_MAX-1:0] search_bira_col_en,
    output logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] search_bira_col_addr
);

  // A candidate is a set of at most two table entries that take the free spare rows. Its
  // columns are then every failing bit of the other entries.
  localparam int unsigned ROW_PICK_MAX = (SPARE_ROWS < 2) ? SPARE_ROWS : 2;
  localparam int unsigned PAIRS = (ROW_PICK_MAX == 2) ? ENTRY_N * (ENTRY_N - 1) / 2 : 0;
  localparam int unsigned SINGLES = (ROW_PICK_MAX >= 1) ? ENTRY_N : 0;
  localparam int unsigned CAND_N = 1 + SINGLES + PAIRS;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRY_N + 1);
  localparam int unsigned COLUMN_IDX_W = clog2_min1(COLUMN_N);
  // cost classes 0 to 4 new spares
  localparam int unsigned COST_N = 5;

  typedef logic [CAND_N-1:0][ENTRY_N-1:0] cand_entries_t;
  typedef logic [CAND_N-1:0][ENTRY_IDX_W-1:0] cand_index_t;
  typedef logic [CAND_N-1:0][1:0] cand_rows_t;
  typedef logic [COLUMN_N-1:0] column_vec_t;
  typedef logic [CAND_N-1:0] cand_vec_t;

  function automatic cand_entries_t cand_entries();
    cand_entries_t entries = '0;
    int unsigned   cand = 1;
    for (int unsigned first = 0; first < ENTRY_N; first++) begin
      if (SINGLES != 0) begin
        entries[cand][first] = 1'b1;
        cand++;
      end
    end
    for (int unsigned first = 0; first < ENTRY_N; first++) begin
      for (int unsigned second = first + 1; second < ENTRY_N; second++) begin
        if (PAIRS != 0) begin
          entries[cand][first]  = 1'b1;
          entries[cand][second] = 1'b1;
          cand++;
        end
      end
    end
    return entries;
  endfunction

  // first and second entry of each candidate, ENTRY_N where it has none
  function automatic cand_index_t cand_index(int unsigned which);
    cand_index_t   index = '0;
    cand_entries_t entries = cand_entries();
    for (int unsigned cand = 0; cand < CAND_N; cand++) begin
      int unsigned seen = 0;
      index[cand] = ENTRY_IDX_W'(ENTRY_N);
      for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
        if (entries[cand][entry]) begin
          if (seen == which) begin
            index[cand] = ENTRY_IDX_W'(entry);
          end
          seen++;
        end
      end
    end
    return index;
  endfunction

  function automatic cand_rows_t cand_rows();
    cand_rows_t rows = '0;
    cand_entries_t entries = cand_entries();
    for (int unsigned cand = 0; cand < CAND_N; cand++) begin
      rows[cand] = 2'($countones(entries[cand]));
    end
    return rows;
  endfunction

  localparam cand_entries_t CAND_ENTRIES = cand_entries();
  localparam cand_rows_t CAND_ROWS = cand_rows();
  localparam cand_index_t CAND_FIRST = cand_index(0);
  localparam cand_index_t CAND_SECOND = cand_index(1);

  function automatic column_vec_t column_below(column_vec_t value);
    logic [COLUMN_N:0] below = {value, 1'b0};
    for (int unsigned shift = 1; shift < COLUMN_N; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return below[COLUMN_N-1:0];
  endfunction

  function automatic column_vec_t column_above(column_vec_t value);
    logic [COLUMN_N:0] above = {1'b0, value} >> 1;
    for (int unsigned shift = 1; shift < COLUMN_N; shift = shift * 2) begin
      above = above | (above >> shift);
    end
    return above[COLUMN_N-1:0];
  endfunction

  function automatic cand_vec_t cand_first(cand_vec_t request);
    logic [CAND_N:0] below = {request, 1'b0};
    for (int unsigned shift = 1; shift < CAND_N; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return request & ~below[CAND_N-1:0];
  endfunction

  logic [SPARE_MAX-1:0] row_open;
  logic [SPARE_MAX-1:0] col_open;
  logic [1:0] rows_left;
  logic [1:0] cols_left;
  logic rows_left_unused;

  logic [CAND_N-1:0][COST_N-1:0] cost;
  logic [CAND_N-1:0][1:0][COLUMN_IDX_W-1:0] cand_col;
  logic [CAND_N-1:0][COST_N-1:0] cost_s1_q;
  logic [CAND_N-1:0][1:0][COLUMN_IDX_W-1:0] cand_col_s1_q;
  logic valid_s1_q;
  logic unrep_s1_q;

  logic [COST_N-1:0] cost_any;
  logic [COST_N-1:0] cost_min;
  cand_vec_t cand_match;
  cand_vec_t cand_pick;
  logic [1:0] pick_rows;
  logic [1:0] pick_cols;
  logic [1:0][ROW_BITS-1:0] pick_row;
  logic [1:0][COLUMN_IDX_W-1:0] pick_index;
  logic [1:0][BIT_IDX_W-1:0] pick_col;

  assign row_open = bira_search_row_free & ~loop_search_row_en;
  assign col_open = bira_search_col_free & ~loop_search_col_en;
  assign rows_left = 2'(row_open[0]) + 2'(row_open[1]);
  assign cols_left = 2'(col_open[0]) + 2'(col_open[1]);
  // without spare rows no candidate takes a row
  assign rows_left_unused = ^rows_left;

  // S1: every candidate, its cost class and its columns
  for (genvar cand = 0; cand < CAND_N; cand++) begin : g_cand
    column_vec_t need;
    column_vec_t lowest;
    column_vec_t highest;
    logic [1:0] need_count;
    logic [2:0] total;
    logic rows_fit;
    logic fits;

    always_comb begin
      need = '0;
      for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
        if (!CAND_ENTRIES[cand][entry]) begin
          need = need | loop_search_entry_cols[entry];
        end
      end
    end

    assign lowest = need & ~column_below(need);
    assign highest = need & ~column_above(need);
    assign need_count = ((need & ~lowest & ~highest) != '0) ? 2'd3 :
        ((need & ~lowest) != '0) ? 2'd2 : 2'(need != '0);

    if (CAND_ROWS[cand] == 2'd0) begin : g_no_row
      assign rows_fit = 1'b1;
    end else begin : g_rows
      assign rows_fit = rows_left >= CAND_ROWS[cand];
    end

    assign fits = ((CAND_ENTRIES[cand] & ~loop_search_entry_live) == '0) &&
        ((loop_search_entry_must & loop_search_entry_live & ~CAND_ENTRIES[cand]) == '0) &&
        ((loop_search_entry_no_row & CAND_ENTRIES[cand]) == '0) &&
        rows_fit && (need_count <= cols_left);
    assign total = 3'(CAND_ROWS[cand]) + 3'(need_count);

    always_comb begin
      for (int unsigned klass = 0; klass < COST_N; klass++) begin
        cost[cand][klass] = fits && (total == 3'(klass));
      end
      cand_col[cand] = '0;
      for (int unsigned column = 0; column < COLUMN_N; column++) begin
        if (lowest[column]) begin
          cand_col[cand][0] = cand_col[cand][0] | COLUMN_IDX_W'(column);
        end
        if (highest[column]) begin
          cand_col[cand][1] = cand_col[cand][1] | COLUMN_IDX_W'(column);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      unrep_s1_q <= 1'b0;
    end else if (bira_search_clear) begin
      valid_s1_q <= 1'b0;
      unrep_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= bira_search_start;
      unrep_s1_q <= bira_search_unrep;
    end
  end

  // The candidates are read only while valid_s1_q is set, so they load in every cycle. An
  // enable from the start would bring the wrapper's run controls onto every candidate flop.
  always_ff @(posedge clk) begin
    cost_s1_q <= cost;
    cand_col_s1_q <= cand_col;
  end

  // S2: the first candidate of the lowest cost
  always_comb begin
    cost_any = '0;
    for (int unsigned cand = 0; cand < CAND_N; cand++) begin
      cost_any = cost_any | cost_s1_q[cand];
    end
    cost_min = cost_any & ~(cost_any << 1) & ~(cost_any << 2) & ~(cost_any << 3) & ~(cost_any << 4);
    for (int unsigned cand = 0; cand < CAND_N; cand++) begin
      cand_match[cand] = (cost_s1_q[cand] & cost_min) != '0;
    end
  end

  assign cand_pick = cand_first(cand_match);

  // The pick, each cost class and each list position are one-hot, so the selects below OR
  // their choices together. An if chain would leave a priority mux as deep as the list.
  always_comb begin
    pick_rows  = '0;
    pick_cols  = '0;
    pick_row   = '0;
    pick_index = '0;
    for (int unsigned cand = 0; cand < CAND_N; cand++) begin
      if (cand_pick[cand]) begin
        pick_rows = pick_rows | CAND_ROWS[cand];
        for (int unsigned klass = 0; klass < COST_N; klass++) begin
          if (cost_s1_q[cand][klass]) begin
            pick_cols = pick_cols | 2'(klass - int'(CAND_ROWS[cand]));
          end
        end
        pick_index = pick_index | cand_col_s1_q[cand];
        if (CAND_FIRST[cand] < ENTRY_IDX_W'(ENTRY_N)) begin
          pick_row[0] = pick_row[0] | loop_search_entry_row[CAND_FIRST[cand]];
        end
        if (CAND_SECOND[cand] < ENTRY_IDX_W'(ENTRY_N)) begin
          pick_row[1] = pick_row[1] | loop_search_entry_row[CAND_SECOND[cand]];
        end
      end
    end
  end

  // the columns of a candidate are registered as list positions, read out for the pick only
  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      pick_col[index] = '0;
      for (int unsigned column = 0; column < COLUMN_N; column++) begin
        if (pick_index[index] == COLUMN_IDX_W'(column)) begin
          pick_col[index] = pick_col[index] | loop_search_column[column];
        end
      end
    end
  end

  // the picked rows and columns fill the open slots in order
  always_comb begin
    search_bira_row_en   = '0;
    search_bira_row_addr = '0;
    search_bira_col_en   = '0;
    search_bira_col_addr = '0;
    if (row_open[0]) begin
      search_bira_row_en[0]   = pick_rows != '0;
      search_bira_row_addr[0] = pick_row[0];
      search_bira_row_en[1]   = pick_rows == 2'd2;
      search_bira_row_addr[1] = pick_row[1];
    end else begin
      search_bira_row_en[1]   = pick_rows != '0;
      search_bira_row_addr[1] = pick_row[0];
    end
    if (col_open[0]) begin
      search_bira_col_en[0]   = pick_cols != '0;
      search_bira_col_addr[0] = pick_col[0];
      search_bira_col_en[1]   = pick_cols == 2'd2;
      search_bira_col_addr[1] = pick_col[1];
    end else begin
      search_bira_col_en[1]   = pick_cols != '0;
      search_bira_col_addr[1] = pick_col[0];
    end
  end

  assign search_bira_valid = valid_s1_q;
  assign search_bira_repairable = !unrep_s1_q && (cost_any != '0);

endmodule
