module gmb_bira_loop
  import gmb_pkg::*;
#(
    parameter int unsigned SPARE_COLS = 1,
    parameter int unsigned ROW_BITS = ROW_W,
    parameter int unsigned ENTRIES = 1,
    parameter int unsigned ENTRY_N = 1,
    parameter int unsigned COLUMN_N = 1
) (
    input logic clk,
    input logic rst_n,

    input logic bira_loop_clear,
    input logic bira_loop_idle_en,
    input logic [SPARE_MAX-1:0] bira_loop_start_row_free,
    input logic [SPARE_MAX-1:0] bira_loop_start_col_free,

    input logic queue_loop_valid,
    input logic [ROW_BITS-1:0] queue_loop_row,
    input logic queue_loop_row_used,
    input logic queue_loop_col_used,
    input logic queue_loop_more,
    input logic [1:0] queue_loop_bit_valid,
    input logic [1:0][BIT_IDX_W-1:0] queue_loop_bit_idx,
    input logic [ROW_BITS-1:0] queue_loop_next_row,
    input logic [1:0][BIT_IDX_W-1:0] queue_loop_next_bit_idx,

    output logic loop_queue_pop,
    output logic loop_bira_alloc,
    output logic loop_bira_unrep,

    output logic [SPARE_MAX-1:0] loop_search_row_en,
    output logic [SPARE_MAX-1:0][ROW_BITS-1:0] loop_search_row_addr,
    output logic [SPARE_MAX-1:0] loop_search_col_en,
    output logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] loop_search_col_addr,
    output logic [ENTRY_N-1:0] loop_search_entry_live,
    output logic [ENTRY_N-1:0] loop_search_entry_must,
    output logic [ENTRY_N-1:0] loop_search_entry_no_row,
    output logic [ENTRY_N-1:0][ROW_BITS-1:0] loop_search_entry_row,
    output logic [ENTRY_N-1:0][COLUMN_N-1:0] loop_search_entry_cols,
    output logic [COLUMN_N-1:0][BIT_IDX_W-1:0] loop_search_column
);

  // column_fill_q[c][k] is set while more than k entries hold list position c
  localparam int unsigned FILL_N = (ENTRY_N < 3) ? 3 : ENTRY_N;

  typedef logic [ENTRY_N-1:0] entry_vec_t;
  typedef logic [COLUMN_N-1:0] column_vec_t;
  typedef logic [SPARE_MAX-1:0] slot_vec_t;

  typedef enum logic [3:0] {
    ACT_IDLE,
    ACT_DROP,
    ACT_INSERT,
    ACT_HEAD_ROW,
    ACT_HEAD_COL0,
    ACT_HEAD_COL1,
    ACT_SCAN_ROW,
    ACT_SCAN_COL,
    ACT_UNREPAIRABLE
  } action_e;

  // entries: one failing row each, with its failing data bits as a mask over the column
  // list, or marked as needing a spare row
  logic [ENTRY_N-1:0][ROW_BITS-1:0] entry_row_q;
  entry_vec_t entry_must_q;
  entry_vec_t entry_no_row_q;
  logic [ENTRY_N-1:0][COLUMN_N-1:0] entry_cols_q;
  logic [COLUMN_N-1:0][BIT_IDX_W-1:0] column_q;

  slot_vec_t new_row_en_q;
  logic [SPARE_MAX-1:0][ROW_BITS-1:0] new_row_addr_q;
  slot_vec_t new_col_en_q;
  logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] new_col_addr_q;
  logic unrep_q;

  // summaries of the table and the spares, kept up to date with each write
  entry_vec_t entry_live_q;
  entry_vec_t entry_two_q;
  logic [COLUMN_N-1:0][FILL_N-1:0] column_fill_q;
  column_vec_t column_no_row_q;
  slot_vec_t row_open_q;
  slot_vec_t col_open_q;
  column_vec_t column_at_rows_q;

  column_vec_t column_live;
  logic rows_one;
  logic cols_one;
  logic cols_two;
  logic room;
  entry_vec_t entry_pick;
  column_vec_t column_pick_a;
  column_vec_t column_pick_b;
  slot_vec_t row_slot_pick;
  slot_vec_t col_slot_pick;

  // the head's addresses against the table and the new spares, whether live or not
  entry_vec_t head_row_match_q;
  logic [1:0][COLUMN_N-1:0] head_col_match_q;
  slot_vec_t head_row_spare_q;
  logic [1:0][SPARE_MAX-1:0] head_col_spare_q;
  logic head_bits_same;
  entry_vec_t next_row_match;
  logic [1:0][COLUMN_N-1:0] next_col_match;
  slot_vec_t next_row_spare;
  logic [1:0][SPARE_MAX-1:0] next_col_spare;
  logic next_row_same;
  logic [1:0][1:0] next_bit_same;
  logic head_load;
  entry_vec_t entry_insert;
  logic [1:0][COLUMN_N-1:0] column_insert;
  entry_vec_t row_match_next;
  logic [1:0][COLUMN_N-1:0] col_match_next;
  slot_vec_t row_spare_next;
  logic [1:0][SPARE_MAX-1:0] col_spare_next;

  logic row_covered;
  logic [1:0] bit_covered;
  logic [1:0] bit_new;
  entry_vec_t hit;
  logic hit_any;
  logic hit_must;
  logic [1:0] hit_bits;
  logic [1:0][COLUMN_N-1:0] column_hit;
  logic [1:0] column_hit_any;
  logic [1:0] bit_in_hit;
  logic [1:0] bit_add;
  logic [2:0] merged_bits;
  logic [1:0] new_bits;
  logic overflow;
  column_vec_t add_cols;
  logic [1:0] column_write;
  logic [1:0][COLUMN_N-1:0] column_write_pick;

  logic head_drop;
  logic head_fatal;
  logic head_fit;
  logic insert_must;
  logic insert_fatal;
  logic head_must_row;
  logic [1:0] head_must_col;

  // must-repair rows and columns of the table, registered from its next state
  entry_vec_t scan_fatal_q;
  entry_vec_t scan_row_q;
  column_vec_t scan_col_q;
  logic scan_fatal;
  logic scan_row_any;
  logic scan_col_any;
  entry_vec_t scan_row_pick;
  column_vec_t scan_col_pick;

  action_e action;
  logic head_take;
  logic head_hold;
  logic insert_any;
  logic insert_cols;
  logic insert_clear;
  logic merged_two;
  column_vec_t hit_cols;
  column_vec_t scan_row_cols;
  column_vec_t column_up;
  column_vec_t column_down;
  entry_vec_t [1:0] entry_has_bit;
  entry_vec_t entry_has_scan;
  entry_vec_t entry_has_clear;
  column_vec_t clear_cols;
  logic row_write;
  logic [ROW_BITS-1:0] row_write_addr;
  logic col_write;
  logic [BIT_IDX_W-1:0] col_write_addr;

  entry_vec_t entry_must_next;
  logic [ENTRY_N-1:0][COLUMN_N-1:0] entry_cols_next;
  entry_vec_t entry_live_next;
  entry_vec_t entry_two_next;
  logic [COLUMN_N-1:0][FILL_N-1:0] column_fill_next;
  column_vec_t column_no_row_next;
  slot_vec_t row_open_next;
  slot_vec_t col_open_next;
  logic rows_one_next;
  logic rows_two_next;
  logic cols_one_next;
  logic cols_two_next;
  entry_vec_t entry_no_row_next;
  entry_vec_t entry_over_cols_next;
  column_vec_t column_over_rows_next;
  column_vec_t column_at_rows_next;
  entry_vec_t scan_fatal_next;
  entry_vec_t scan_row_next;
  column_vec_t scan_col_next;

  function automatic entry_vec_t entry_first(entry_vec_t request);
    logic [ENTRY_N:0] below = {request, 1'b0};
    for (int unsigned shift = 1; shift < ENTRY_N; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return request & ~below[ENTRY_N-1:0];
  endfunction

  function automatic column_vec_t column_first(column_vec_t request);
    logic [COLUMN_N:0] below = {request, 1'b0};
    for (int unsigned shift = 1; shift < COLUMN_N; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return request & ~below[COLUMN_N-1:0];
  endfunction

  function automatic slot_vec_t slot_first(slot_vec_t request);
    return request & ~(request << 1);
  endfunction

  // state summaries
  always_comb begin
    for (int unsigned column = 0; column < COLUMN_N; column++) begin
      column_live[column] = column_fill_q[column][0];
    end
  end

  assign rows_one = |row_open_q;
  assign cols_one = |col_open_q;
  assign cols_two = &col_open_q;

  assign room = (ENTRIES != 0) && !(&entry_live_q);

  assign entry_pick = entry_first(~entry_live_q);
  assign column_pick_a = column_first(~column_live);
  assign column_pick_b = column_first(~column_live & ~column_pick_a);
  assign row_slot_pick = slot_first(row_open_q);
  assign col_slot_pick = slot_first(col_open_q);

  // head against the state
  always_comb begin
    row_covered = |(new_row_en_q & head_row_spare_q);
    for (int unsigned index = 0; index < 2; index++) begin
      bit_covered[index] = |(new_col_en_q & head_col_spare_q[index]);
    end
    bit_new = queue_loop_bit_valid & ~bit_covered;
  end

  always_comb begin
    hit = entry_live_q & head_row_match_q;
    for (int unsigned index = 0; index < 2; index++) begin
      column_hit[index] = column_live & head_col_match_q[index];
      column_hit_any[index] = |column_hit[index];
      // a list position that an entry holds is live
      for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
        entry_has_bit[index][entry] = |(entry_cols_q[entry] & head_col_match_q[index]);
      end
      bit_in_hit[index] = |(hit & entry_has_bit[index]);
    end
    hit_any = |hit;
    hit_must = |(hit & entry_must_q);
    hit_bits = (|(hit & entry_two_q)) ? 2'd2 : 2'(|(hit & ~entry_must_q));
    bit_add = bit_new & ~bit_in_hit;
    new_bits = 2'(bit_new[0]) + 2'(bit_new[1]);
    merged_bits = hit_any ? 3'(hit_bits) + 3'(bit_add[0]) + 3'(bit_add[1]) : 3'(new_bits);
    overflow = merged_bits > 3'(SPARE_COLS);
  end

  // columns a new bit takes: its list position, or a free one; a bit without a list position
  // is in no entry
  always_comb begin
    column_write[0] = bit_new[0] && !column_hit_any[0];
    column_write[1] = bit_new[1] && !column_hit_any[1];
    column_write_pick[0] = column_pick_a;
    column_write_pick[1] = column_write[0] ? column_pick_b : column_pick_a;
    add_cols = '0;
    for (int unsigned index = 0; index < 2; index++) begin
      if (bit_add[index]) begin
        add_cols = add_cols |
            (column_hit_any[index] ? column_hit[index] : column_write_pick[index]);
      end
    end
  end

  // head decisions
  assign head_drop = row_covered || !(queue_loop_more || queue_loop_col_used || (bit_new != '0));
  assign head_fatal = queue_loop_row_used && (queue_loop_more || queue_loop_col_used);
  assign head_fit = hit_any || room;
  assign insert_must = queue_loop_more || queue_loop_col_used || overflow;
  assign insert_fatal = queue_loop_row_used && overflow;
  assign head_must_row = !queue_loop_row_used && (queue_loop_more || queue_loop_col_used ||
      (cols_two ? (new_bits > 2'd2) : cols_one ? (new_bits > 2'd1) : (new_bits != '0)));

  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      head_must_col[index] = bit_new[index] && (queue_loop_row_used || !rows_one ||
          ((column_hit[index] & column_at_rows_q) != '0));
    end
  end

  assign scan_fatal = scan_fatal_q != '0;
  assign scan_row_any = scan_row_q != '0;
  assign scan_col_any = scan_col_q != '0;
  assign scan_row_pick = entry_first(scan_row_q);
  assign scan_col_pick = column_first(scan_col_q);

  // One action per clk cycle, and at most one allocation. A head that falls through to the
  // scan is no must-repair, so a free row and a free column are left, and the scan with a
  // head waiting has no arm for a missing spare. Without a free column every live entry is
  // over the columns and is found as fatal or as a must-repair row, so a must-repair
  // column is only ever found with a column free.
  always_comb begin
    action = ACT_IDLE;
    if (unrep_q) begin
      action = ACT_IDLE;
    end else if (queue_loop_valid) begin
      if (head_drop) begin
        action = ACT_DROP;
      end else if (head_fatal) begin
        action = ACT_UNREPAIRABLE;
      end else if (head_fit) begin
        action = ACT_INSERT;
      end else if (head_must_row) begin
        action = rows_one ? ACT_HEAD_ROW : ACT_UNREPAIRABLE;
      end else if (head_must_col[0]) begin
        action = cols_one ? ACT_HEAD_COL0 : ACT_UNREPAIRABLE;
      end else if (head_must_col[1]) begin
        action = cols_one ? ACT_HEAD_COL1 : ACT_UNREPAIRABLE;
      end else if (scan_fatal) begin
        action = ACT_UNREPAIRABLE;
      end else if (scan_row_any) begin
        action = ACT_SCAN_ROW;
      end else if (scan_col_any) begin
        action = ACT_SCAN_COL;
      end else begin
        // no must-repair left and the table is full, so the rows cannot be covered
        action = ACT_UNREPAIRABLE;
      end
    end else if (bira_loop_idle_en) begin
      if (scan_fatal) begin
        action = ACT_UNREPAIRABLE;
      end else if (scan_row_any) begin
        action = rows_one ? ACT_SCAN_ROW : ACT_UNREPAIRABLE;
      end else if (scan_col_any) begin
        action = ACT_SCAN_COL;
      end
    end
  end

  // The head stays only for an allocation that leaves it a fail to place. This is the
  // action chain above reduced to its hold cases, so that the pop needs no overflow count.
  assign head_hold = !head_drop && !head_fatal && !head_fit && !head_must_row &&
      (head_must_col[0] ? (cols_one && bit_new[1]) : head_must_col[1] ? (cols_one && bit_new[0]) :
      (!scan_fatal && (scan_row_any || scan_col_any)));
  assign loop_queue_pop = queue_loop_valid && !unrep_q && !head_hold;

  // allocation
  always_comb begin
    row_write = 1'b0;
    row_write_addr = queue_loop_row;
    col_write = 1'b0;
    col_write_addr = queue_loop_bit_idx[0];
    clear_cols = '0;
    case (action)
      ACT_HEAD_ROW: begin
        row_write = 1'b1;
      end
      ACT_SCAN_ROW: begin
        row_write = 1'b1;
        row_write_addr = '0;
        for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
          if (scan_row_pick[entry]) begin
            row_write_addr = entry_row_q[entry];
          end
        end
      end
      ACT_HEAD_COL0: begin
        col_write  = 1'b1;
        clear_cols = column_hit[0];
      end
      ACT_HEAD_COL1: begin
        col_write = 1'b1;
        col_write_addr = queue_loop_bit_idx[1];
        clear_cols = column_hit[1];
      end
      ACT_SCAN_COL: begin
        col_write = 1'b1;
        col_write_addr = '0;
        for (int unsigned column = 0; column < COLUMN_N; column++) begin
          if (scan_col_pick[column]) begin
            col_write_addr = column_q[column];
          end
        end
        clear_cols = scan_col_pick;
      end
      default: begin
      end
    endcase
  end

  assign loop_bira_alloc = row_write || col_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_row_en_q <= '0;
      new_col_en_q <= '0;
      unrep_q <= 1'b0;
    end else if (bira_loop_clear) begin
      new_row_en_q <= '0;
      new_col_en_q <= '0;
      unrep_q <= 1'b0;
    end else begin
      if (row_write) begin
        new_row_en_q <= new_row_en_q | row_slot_pick;
      end
      if (col_write) begin
        new_col_en_q <= new_col_en_q | col_slot_pick;
      end
      // a fail in a spare row in use with more bits than spare columns ends the run as an
      // insert that writes nothing, so that the action waits for no overflow count
      if ((action == ACT_UNREPAIRABLE) || ((action == ACT_INSERT) && insert_fatal)) begin
        unrep_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
      if (row_write && row_slot_pick[slot]) begin
        new_row_addr_q[slot] <= row_write_addr;
      end
      if (col_write && col_slot_pick[slot]) begin
        new_col_addr_q[slot] <= col_write_addr;
      end
    end
  end

  // table and summary updates, selected by the action from terms formed beside the decision
  assign insert_any = (action == ACT_INSERT) && !hit_must && !insert_fatal;

  // The head's row and new list positions are written whenever the head reaches the
  // insert, even when it turns out unrepairable or must-repair, so that these writes do
  // not wait for the overflow count. A row or position that no entry holds is never read.
  assign head_take = queue_loop_valid && !unrep_q && !head_drop && !head_fatal && head_fit;
  assign insert_cols = insert_any && !insert_must;
  assign insert_clear = insert_any && insert_must && hit_any;
  assign merged_two = merged_bits >= 3'd2;

  always_comb begin
    hit_cols = '0;
    scan_row_cols = '0;
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      if (hit[entry]) begin
        hit_cols = hit_cols | entry_cols_q[entry];
      end
      if (scan_row_pick[entry]) begin
        scan_row_cols = scan_row_cols | entry_cols_q[entry];
      end
      entry_has_scan[entry] = |(entry_cols_q[entry] & scan_col_pick);
    end
  end

  always_comb begin
    column_up = insert_cols ? add_cols : '0;
    column_down = '0;
    entry_has_clear = '0;
    case (action)
      ACT_INSERT: begin
        column_down = insert_clear ? hit_cols : '0;
      end
      ACT_SCAN_ROW: begin
        column_down = scan_row_cols;
      end
      ACT_HEAD_COL0: begin
        entry_has_clear = entry_has_bit[0];
      end
      ACT_HEAD_COL1: begin
        entry_has_clear = entry_has_bit[1];
      end
      ACT_SCAN_COL: begin
        entry_has_clear = entry_has_scan;
      end
      default: begin
      end
    endcase
  end

  // An entry holds at most two list positions and a cleared position is one-hot, so an
  // entry that held it keeps a position exactly when it held two.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      entry_must_next[entry] = entry_must_q[entry];
      entry_cols_next[entry] = entry_cols_q[entry] & ~clear_cols;
      entry_live_next[entry] = entry_has_clear[entry] ? entry_two_q[entry] : entry_live_q[entry];
      entry_two_next[entry]  = entry_two_q[entry] && !entry_has_clear[entry];
      if (insert_any && hit[entry]) begin
        entry_must_next[entry] = insert_must;
        entry_cols_next[entry] = insert_must ? '0 : (entry_cols_q[entry] | add_cols);
        entry_two_next[entry]  = !insert_must && merged_two;
      end else if (insert_any && !hit_any && entry_pick[entry]) begin
        entry_must_next[entry] = insert_must;
        entry_cols_next[entry] = insert_must ? '0 : add_cols;
        entry_live_next[entry] = 1'b1;
        entry_two_next[entry]  = !insert_must && merged_two;
      end else if ((action == ACT_SCAN_ROW) && scan_row_pick[entry]) begin
        entry_must_next[entry] = 1'b0;
        entry_cols_next[entry] = '0;
        entry_live_next[entry] = 1'b0;
        entry_two_next[entry]  = 1'b0;
      end
    end
    for (int unsigned column = 0; column < COLUMN_N; column++) begin
      column_fill_next[column]   = column_fill_q[column];
      column_no_row_next[column] = column_no_row_q[column];
      if (clear_cols[column]) begin
        column_fill_next[column]   = '0;
        column_no_row_next[column] = 1'b0;
      end else if (column_up[column]) begin
        column_fill_next[column]   = {column_fill_q[column][FILL_N-2:0], 1'b1};
        column_no_row_next[column] = column_no_row_q[column] || queue_loop_row_used;
      end else if (column_down[column]) begin
        column_fill_next[column] = {1'b0, column_fill_q[column][FILL_N-1:1]};
      end
    end
  end

  // must-repair in the next state: more failing bits than free columns, more failing rows
  // than free rows, and the list positions that have as many rows as there are free rows
  assign row_open_next = row_write ? (row_open_q & ~row_slot_pick) : row_open_q;
  assign col_open_next = col_write ? (col_open_q & ~col_slot_pick) : col_open_q;
  assign rows_one_next = |row_open_next;
  assign rows_two_next = &row_open_next;
  assign cols_one_next = |col_open_next;
  assign cols_two_next = &col_open_next;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      entry_over_cols_next[entry] = cols_two_next ? 1'b0 : cols_one_next ? entry_two_next[entry] :
          (entry_live_next[entry] && !entry_must_next[entry]);
    end
    for (int unsigned column = 0; column < COLUMN_N; column++) begin
      column_over_rows_next[column] = rows_two_next ? column_fill_next[column][2] :
          rows_one_next ? column_fill_next[column][1] : column_fill_next[column][0];
      column_at_rows_next[column] = rows_two_next ? column_fill_next[column][1] :
          column_fill_next[column][0];
    end
  end

  // fatal entries, must-repair rows and must-repair list positions of the next state
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      entry_no_row_next[entry] = entry_insert[entry] ? queue_loop_row_used : entry_no_row_q[entry];
    end
    scan_fatal_next = entry_live_next & entry_no_row_next & entry_over_cols_next;
    scan_row_next = entry_live_next & ~entry_no_row_next & (entry_must_next | entry_over_cols_next);
    for (int unsigned column = 0; column < COLUMN_N; column++) begin
      scan_col_next[column] = column_fill_next[column][0] &&
          (column_over_rows_next[column] || column_no_row_next[column]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_must_q <= '0;
      entry_cols_q <= '0;
      entry_live_q <= '0;
      entry_two_q <= '0;
      column_fill_q <= '0;
      column_no_row_q <= '0;
      row_open_q <= '0;
      col_open_q <= '0;
      column_at_rows_q <= '0;
      scan_fatal_q <= '0;
      scan_row_q <= '0;
      scan_col_q <= '0;
    end else if (bira_loop_clear) begin
      entry_must_q <= '0;
      entry_cols_q <= '0;
      entry_live_q <= '0;
      entry_two_q <= '0;
      column_fill_q <= '0;
      column_no_row_q <= '0;
      row_open_q <= bira_loop_start_row_free;
      col_open_q <= bira_loop_start_col_free;
      column_at_rows_q <= '0;
      scan_fatal_q <= '0;
      scan_row_q <= '0;
      scan_col_q <= '0;
    end else begin
      entry_must_q <= entry_must_next;
      entry_cols_q <= entry_cols_next;
      entry_live_q <= entry_live_next;
      entry_two_q <= entry_two_next;
      column_fill_q <= column_fill_next;
      column_no_row_q <= column_no_row_next;
      row_open_q <= row_open_next;
      col_open_q <= col_open_next;
      column_at_rows_q <= column_at_rows_next;
      scan_fatal_q <= scan_fatal_next;
      scan_row_q <= scan_row_next;
      scan_col_q <= scan_col_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      if (entry_insert[entry]) begin
        entry_row_q[entry] <= queue_loop_row;
        entry_no_row_q[entry] <= queue_loop_row_used;
      end
    end
    for (int unsigned column = 0; column < COLUMN_N; column++) begin
      for (int unsigned index = 0; index < 2; index++) begin
        if (column_insert[index][column]) begin
          column_q[column] <= queue_loop_bit_idx[index];
        end
      end
    end
  end

  // Match vectors of the entry that heads the queue in the next cycle: the head itself, or
  // the entry behind it after a pop. This cycle's writes of entry rows, list positions and
  // spare addresses are applied to them, so they equal a compare of the next head with the
  // next state.
  assign head_load = loop_queue_pop || !queue_loop_valid;
  assign head_bits_same = queue_loop_bit_idx[0] == queue_loop_bit_idx[1];
  assign next_row_same = queue_loop_next_row == queue_loop_row;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      next_row_match[entry] = entry_row_q[entry] == queue_loop_next_row;
      entry_insert[entry]   = head_take && !hit_any && entry_pick[entry];
    end
    for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
      next_row_spare[slot] = new_row_addr_q[slot] == queue_loop_next_row;
    end
    for (int unsigned index = 0; index < 2; index++) begin
      for (int unsigned column = 0; column < COLUMN_N; column++) begin
        next_col_match[index][column] = column_q[column] == queue_loop_next_bit_idx[index];
        column_insert[index][column] = head_take && !hit_must && column_write[index] &&
            column_write_pick[index][column];
      end
      for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
        next_col_spare[index][slot] = new_col_addr_q[slot] == queue_loop_next_bit_idx[index];
      end
      for (int unsigned other = 0; other < 2; other++) begin
        next_bit_same[index][other] = queue_loop_next_bit_idx[index] == queue_loop_bit_idx[other];
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      if (head_load) begin
        row_match_next[entry] = entry_insert[entry] ? next_row_same : next_row_match[entry];
      end else begin
        row_match_next[entry] = entry_insert[entry] || head_row_match_q[entry];
      end
    end
    for (int unsigned index = 0; index < 2; index++) begin
      for (int unsigned column = 0; column < COLUMN_N; column++) begin
        if (head_load) begin
          col_match_next[index][column] = column_insert[0][column] ? next_bit_same[index][0] :
              column_insert[1][column] ? next_bit_same[index][1] : next_col_match[index][column];
        end else begin
          col_match_next[index][column] = (column_insert[index][column]) ||
              (column_insert[1-index][column] && head_bits_same) ||
              (!(column_insert[0][column] || column_insert[1][column]) &&
               head_col_match_q[index][column]);
        end
      end
    end
    for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
      if (head_load) begin
        row_spare_next[slot] = next_row_spare[slot];
        if (row_write && row_slot_pick[slot]) begin
          row_spare_next[slot] = (action == ACT_HEAD_ROW) ? next_row_same :
              |(scan_row_pick & next_row_match);
        end
      end else begin
        row_spare_next[slot] = head_row_spare_q[slot];
        if (row_write && row_slot_pick[slot]) begin
          row_spare_next[slot] = (action == ACT_HEAD_ROW) || |(scan_row_pick & head_row_match_q);
        end
      end
    end
    for (int unsigned index = 0; index < 2; index++) begin
      for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
        if (head_load) begin
          col_spare_next[index][slot] = next_col_spare[index][slot];
          if (col_write && col_slot_pick[slot]) begin
            col_spare_next[index][slot] = (action == ACT_HEAD_COL0) ? next_bit_same[index][0] :
                (action == ACT_HEAD_COL1) ? next_bit_same[index][1] :
                |(scan_col_pick & next_col_match[index]);
          end
        end else begin
          col_spare_next[index][slot] = head_col_spare_q[index][slot];
          if (col_write && col_slot_pick[slot]) begin
            col_spare_next[index][slot] = (action == ACT_HEAD_COL0) ?
                ((index == 0) || head_bits_same) : (action == ACT_HEAD_COL1) ?
                ((index == 1) || head_bits_same) : |(scan_col_pick & head_col_match_q[index]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    head_row_match_q <= row_match_next;
    head_col_match_q <= col_match_next;
    head_row_spare_q <= row_spare_next;
    head_col_spare_q <= col_spare_next;
  end

  assign loop_bira_unrep = unrep_q;
  assign loop_search_row_en = new_row_en_q;
  assign loop_search_row_addr = new_row_addr_q;
  assign loop_search_col_en = new_col_en_q;
  assign loop_search_col_addr = new_col_addr_q;
  assign loop_search_entry_live = entry_live_q;
  assign loop_search_entry_must = entry_must_q;
  assign loop_search_entry_no_row = entry_no_row_q;
  assign loop_search_entry_row = entry_row_q;
  assign loop_search_entry_cols = entry_cols_q;
  assign loop_search_column = column_q;

endmodule
