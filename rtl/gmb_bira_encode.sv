module gmb_bira_encode
  import gmb_pkg::*;
#(
    parameter int unsigned WIDTH = DATA_W
) (
    input logic [ROW_W-1:0] fail_row,
    input logic [WIDTH-1:0] fail_bits,
    input logic [WIDTH-1:0] used_col_mask,
    input logic [SPARE_MAX-1:0] used_row_en,
    input logic [SPARE_MAX-1:0][ROW_W-1:0] used_row_addr,

    output logic encode_row_used,
    output logic encode_col_used,
    output logic encode_more,
    output logic [1:0] encode_bit_valid,
    output logic [1:0][BIT_IDX_W-1:0] encode_bit_idx
);

  typedef logic [WIDTH-1:0] bits_t;

  logic [WIDTH-1:0] free_bits;
  logic [WIDTH-1:0] lowest;
  logic [WIDTH-1:0] highest;

  // bits with a set bit below them, with a log-depth prefix OR
  function automatic bits_t set_below(bits_t value);
    logic [WIDTH:0] below = {value, 1'b0};
    for (int unsigned shift = 1; shift < WIDTH; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return below[WIDTH-1:0];
  endfunction

  function automatic bits_t set_above(bits_t value);
    logic [WIDTH:0] above = {1'b0, value} >> 1;
    for (int unsigned shift = 1; shift < WIDTH; shift = shift * 2) begin
      above = above | (above >> shift);
    end
    return above[WIDTH-1:0];
  endfunction

  function automatic logic [BIT_IDX_W-1:0] one_hot_index(bits_t one_hot);
    logic [BIT_IDX_W-1:0] index = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (one_hot[bit_index]) begin
        index = index | BIT_IDX_W'(bit_index);
      end
    end
    return index;
  endfunction

  // bits in a spare column in use need a spare row and leave the column search
  assign free_bits = fail_bits & ~used_col_mask;
  assign encode_col_used = |(fail_bits & used_col_mask);

  assign lowest = free_bits & ~set_below(free_bits);
  assign highest = free_bits & ~set_above(free_bits);

  assign encode_bit_valid[0] = |free_bits;
  assign encode_bit_valid[1] = |(free_bits & ~lowest);
  assign encode_more = |(free_bits & ~lowest & ~highest);
  assign encode_bit_idx[0] = one_hot_index(lowest);
  assign encode_bit_idx[1] = one_hot_index(highest);

  always_comb begin
    encode_row_used = 1'b0;
    for (int unsigned slot = 0; slot < SPARE_MAX; slot++) begin
      if (used_row_en[slot] && (used_row_addr[slot] == fail_row)) begin
        encode_row_used = 1'b1;
      end
    end
  end

endmodule
