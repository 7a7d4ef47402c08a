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
    input logic [SPARE_MAX-1:0] bira_loop_row_free,
    input logic [SPARE_MAX-1:0] bira_loop_col_free,

    input logic queue_loop_valid,
    input logic [ROW_BITS-1:0] queue_loop_row,
    input logic queue_loop_row_used,
    input logic queue_loop_col_used,
    input logic queue_loop_more,
    input logic [1:0] queue_loop_bit_valid,
    input logic [1:0][BIT_IDX_W-1:0] queue_loop_bit_idx,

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

  entry_vec_t entry_live;
  entry_vec_t entry_two;
  logic [COLUMN_N-1:0][1:0] column_count;
  logic [3:0] live_count;
  entry_vec_t entry_over_cols;
  column_vec_t column_live;
  column_vec_t column_two;
  column_vec_t column_three;
  column_vec_t column_no_row;
  column_vec_t column_over_rows;
  column_vec_t column_at_rows;
  slot_vec_t row_open;
  slot_vec_t col_open;
  logic rows_one;
  logic rows_two;
  logic cols_one;
  logic cols_two;
  logic room;
  entry_vec_t entry_pick;
  column_vec_t column_pick_a;
  column_vec_t column_pick_b;
  slot_vec_t row_slot_pick;
  slot_vec_t col_slot_pick;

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

  entry_vec_t scan_row;
  column_vec_t scan_col;
  logic scan_fatal;
  entry_vec_t scan_row_pick;
  column_vec_t scan_col_pick;

  action_e action;
  column_vec_t clear_cols;
  logic row_write;
  logic [ROW_BITS-1:0] row_write_addr;
  logic col_write;
  logic [BIT_IDX_W-1:0] col_write_addr;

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

  function automatic logic column_two_set(column_vec_t request);
    logic [COLUMN_N:0] below = {request, 1'b0};
    for (int unsigned shift = 1; shift < COLUMN_N; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return |(request & below[COLUMN_N-1:0]);
  endfunction

  function automatic slot_vec_t slot_first(slot_vec_t request);
    return request & ~(request << 1);
  endfunction

  // state summaries
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      entry_live[entry] = entry_must_q[entry] || (entry_cols_q[entry] != '0);
      entry_two[entry]  = column_two_set(entry_cols_q[entry]);
    end
    for (int unsigned column = 0; column < COLUMN_N; column++) begin
      column_count[column]  = '0;
      column_three[column]  = 1'b0;
      column_no_row[column] = 1'b0;
      for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
        if (entry_cols_q[entry][column]) begin
          column_three[column] = column_three[column] || (column_count[column] == 2'd2);
          column_count[column] = (column_count[column] == 2'd2) ? 2'd2 : column_count[column] + 1'b1;
          column_no_row[column] = column_no_row[column] || entry_no_row_q[entry];
        end
      end
      column_live[column] = column_count[column] != '0;
      column_two[column]  = column_count[column] == 2'd2;
    end
  end

  assign row_open = bira_loop_row_free & ~new_row_en_q;
  assign col_open = bira_loop_col_free & ~new_col_en_q;
  assign rows_one = |row_open;
  assign rows_two = &row_open;
  assign cols_one = |col_open;
  assign cols_two = &col_open;

  // more failing bits than free columns, and more failing rows than free rows
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      entry_over_cols[entry] = cols_two ? 1'b0 :
          cols_one ? entry_two[entry] : (entry_cols_q[entry] != '0);
    end
    for (int unsigned column = 0; column < COLUMN_N; column++) begin
      column_over_rows[column] = rows_two ? column_three[column] :
          rows_one ? column_two[column] : column_live[column];
      column_at_rows[column] = rows_two ? column_two[column] :
          rows_one ? column_live[column] : 1'b1;
    end
  end

  always_comb begin
    live_count = '0;
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      live_count = live_count + 4'(entry_live[entry]);
    end
    room = live_count < 4'(ENTRIES);
  end

  assign entry_pick = entry_first(~entry_live);
  assign column_pick_a = column_first(~column_live);
  assign column_pick_b = column_first(~column_live & ~column_pick_a);
  assign row_slot_pick = slot_first(row_open);
  assign col_slot_pick = slot_first(col_open);

  // head against the state
  always_comb begin
    row_covered = 1'b0;
    for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
      if (new_row_en_q[slot] && (new_row_addr_q[slot] == queue_loop_row)) begin
        row_covered = 1'b1;
      end
    end
    for (int unsigned index = 0; index < 2; index++) begin
      bit_covered[index] = 1'b0;
      for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
        if (new_col_en_q[slot] && (new_col_addr_q[slot] == queue_loop_bit_idx[index])) begin
          bit_covered[index] = 1'b1;
        end
      end
    end
    bit_new = queue_loop_bit_valid & ~bit_covered;
  end

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      hit[entry] = entry_live[entry] && (entry_row_q[entry] == queue_loop_row);
    end
    for (int unsigned index = 0; index < 2; index++) begin
      for (int unsigned column = 0; column < COLUMN_N; column++) begin
        column_hit[index][column] = column_live[column] &&
            (column_q[column] == queue_loop_bit_idx[index]);
      end
      column_hit_any[index] = |column_hit[index];
    end
    hit_any  = |hit;
    hit_must = |(hit & entry_must_q);
    hit_bits = '0;
    for (int unsigned index = 0; index < 2; index++) begin
      bit_in_hit[index] = 1'b0;
    end
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      if (hit[entry]) begin
        hit_bits = entry_two[entry] ? 2'd2 : 2'((entry_cols_q[entry] != '0));
        for (int unsigned index = 0; index < 2; index++) begin
          bit_in_hit[index] = |(column_hit[index] & entry_cols_q[entry]);
        end
      end
    end
    bit_add = bit_new & ~bit_in_hit;
    new_bits = 2'(bit_new[0]) + 2'(bit_new[1]);
    merged_bits = hit_any ? 3'(hit_bits) + 3'(bit_add[0]) + 3'(bit_add[1]) : 3'(new_bits);
    overflow = merged_bits > 3'(SPARE_COLS);
  end

  // columns a new bit takes: its list position, or a free one
  always_comb begin
    column_write[0] = bit_add[0] && !column_hit_any[0];
    column_write[1] = bit_add[1] && !column_hit_any[1];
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
          ((column_hit[index] & column_at_rows) != '0));
    end
  end

  // must-repair found in the state
  always_comb begin
    scan_fatal = |(entry_live & entry_no_row_q & entry_over_cols);
    scan_row   = entry_live & ~entry_no_row_q & (entry_must_q | entry_over_cols);
    scan_col   = column_live & (column_over_rows | column_no_row);
  end

  assign scan_row_pick = entry_first(scan_row);
  assign scan_col_pick = column_first(scan_col);

  // one action per clk cycle, and at most one allocation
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
        action = insert_fatal ? ACT_UNREPAIRABLE : ACT_INSERT;
      end else if (head_must_row) begin
        action = rows_one ? ACT_HEAD_ROW : ACT_UNREPAIRABLE;
      end else if (head_must_col[0]) begin
        action = cols_one ? ACT_HEAD_COL0 : ACT_UNREPAIRABLE;
      end else if (head_must_col[1]) begin
        action = cols_one ? ACT_HEAD_COL1 : ACT_UNREPAIRABLE;
      end else if (scan_fatal) begin
        action = ACT_UNREPAIRABLE;
      end else if (scan_row != '0) begin
        action = rows_one ? ACT_SCAN_ROW : ACT_UNREPAIRABLE;
      end else if (scan_col != '0) begin
        action = cols_one ? ACT_SCAN_COL : ACT_UNREPAIRABLE;
      end else begin
        // no must-repair left and the table is full, so the rows cannot be covered
        action = ACT_UNREPAIRABLE;
      end
    end else if (bira_loop_idle_en) begin
      if (scan_fatal) begin
        action = ACT_UNREPAIRABLE;
      end else if (scan_row != '0) begin
        action = rows_one ? ACT_SCAN_ROW : ACT_UNREPAIRABLE;
      end else if (scan_col != '0) begin
        action = cols_one ? ACT_SCAN_COL : ACT_UNREPAIRABLE;
      end
    end
  end

  assign loop_queue_pop = (action == ACT_DROP) || (action == ACT_INSERT) ||
      (action == ACT_HEAD_ROW) || (action == ACT_UNREPAIRABLE) ||
      ((action == ACT_HEAD_COL0) && !bit_new[1]) || ((action == ACT_HEAD_COL1) && !bit_new[0]);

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
      if (action == ACT_UNREPAIRABLE) begin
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

  // entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_must_q <= '0;
      entry_cols_q <= '0;
    end else if (bira_loop_clear) begin
      entry_must_q <= '0;
      entry_cols_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
        if ((action == ACT_INSERT) && hit[entry] && !entry_must_q[entry]) begin
          entry_must_q[entry] <= insert_must;
          entry_cols_q[entry] <= insert_must ? '0 : (entry_cols_q[entry] | add_cols);
        end else if ((action == ACT_INSERT) && !hit_any && entry_pick[entry]) begin
          entry_must_q[entry] <= insert_must;
          entry_cols_q[entry] <= insert_must ? '0 : add_cols;
        end else if ((action == ACT_SCAN_ROW) && scan_row_pick[entry]) begin
          entry_must_q[entry] <= 1'b0;
          entry_cols_q[entry] <= '0;
        end else if (clear_cols != '0) begin
          entry_cols_q[entry] <= entry_cols_q[entry] & ~clear_cols;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ENTRY_N; entry++) begin
      if ((action == ACT_INSERT) && !hit_any && entry_pick[entry]) begin
        entry_row_q[entry] <= queue_loop_row;
        entry_no_row_q[entry] <= queue_loop_row_used;
      end
    end
    for (int unsigned column = 0; column < COLUMN_N; column++) begin
      for (int unsigned index = 0; index < 2; index++) begin
        if ((action == ACT_INSERT) && !insert_must && !hit_must && column_write[index] &&
            column_write_pick[index][column]) begin
          column_q[column] <= queue_loop_bit_idx[index];
        end
      end
    end
  end

  assign loop_bira_unrep = unrep_q;
  assign loop_search_row_en = new_row_en_q;
  assign loop_search_row_addr = new_row_addr_q;
  assign loop_search_col_en = new_col_en_q;
  assign loop_search_col_addr = new_col_addr_q;
  assign loop_search_entry_live = entry_live;
  assign loop_search_entry_must = entry_must_q;
  assign loop_search_entry_no_row = entry_no_row_q;
  assign loop_search_entry_row = entry_row_q;
  assign loop_search_entry_cols = entry_cols_q;
  assign loop_search_column = column_q;

endmodule
