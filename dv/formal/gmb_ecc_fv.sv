module gmb_ecc_fv
  import gmb_pkg::*;
#(
    parameter int unsigned DATA_BITS = 8
) (
    input logic clk
);

  localparam int unsigned CHECK_BITS = ecc_check_bits(DATA_BITS);
  localparam int unsigned RAW_BITS = DATA_BITS + CHECK_BITS;
  localparam logic [DATA_W-1:0] DATA_MASK = {DATA_W{1'b1}} >> (DATA_W - DATA_BITS);
  localparam logic [SYND_W-1:0] SYND_MASK = {SYND_W{1'b1}} >> (SYND_W - CHECK_BITS);
  localparam int unsigned POS_W = 8;

  typedef logic [DATA_W-1:0][SYND_W-1:0] column_t;

  function automatic column_t columns();
    column_t matrix = '0;
    for (int unsigned bit_index = 0; bit_index < RAW_BITS; bit_index++) begin
      matrix[bit_index] = ecc_column(DATA_BITS, bit_index);
    end
    return matrix;
  endfunction

  localparam column_t COLUMN = columns();

  // Any data word, bits above the data included, and any two distinct raw bits. The reader
  // takes no $anyconst, so each is a self-holding flop with no reset and no initial value.
  logic [DATA_W-1:0] data;
  logic [ POS_W-1:0] first_pos;
  logic [ POS_W-1:0] second_pos;

  always_ff @(posedge clk) begin
    data <= data;
    first_pos <= first_pos;
    second_pos <= second_pos;
  end

  logic [DATA_W-1:0] enc_raw;
  logic [DATA_W-1:0] single_raw;
  logic [DATA_W-1:0] double_raw;

  always_comb begin
    assume (first_pos < POS_W'(RAW_BITS));
    assume (second_pos < POS_W'(RAW_BITS));
    assume (second_pos != first_pos);
  end

  gmb_ecc_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_enc (
      .data(data),
      .enc_raw(enc_raw)
  );

  assign single_raw = enc_raw ^ (DATA_W'(1) << first_pos);
  assign double_raw = single_raw ^ (DATA_W'(1) << second_pos);

  logic [DATA_W-1:0] clean_data;
  logic [SYND_W-1:0] clean_syndrome;
  gmb_ecc_class_e clean_class;
  logic [DATA_W-1:0] single_data;
  logic [SYND_W-1:0] single_syndrome;
  gmb_ecc_class_e single_class;
  logic [DATA_W-1:0] double_data;
  logic [SYND_W-1:0] double_syndrome;
  gmb_ecc_class_e double_class;

  gmb_ecc_dec #(
      .DATA_BITS(DATA_BITS)
  ) u_clean_dec (
      .raw(enc_raw),
      .dec_data(clean_data),
      .dec_syndrome(clean_syndrome),
      .dec_class(clean_class)
  );

  gmb_ecc_dec #(
      .DATA_BITS(DATA_BITS)
  ) u_single_dec (
      .raw(single_raw),
      .dec_data(single_data),
      .dec_syndrome(single_syndrome),
      .dec_class(single_class)
  );

  gmb_ecc_dec #(
      .DATA_BITS(DATA_BITS)
  ) u_double_dec (
      .raw(double_raw),
      .dec_data(double_data),
      .dec_syndrome(double_syndrome),
      .dec_class(double_class)
  );

  // check bits by the columns of the worked example at 8 data bits, written out
  localparam logic [7:0][4:0] EXAMPLE_COLUMN = {
    5'b11001, 5'b10110, 5'b10101, 5'b10011, 5'b01110, 5'b01101, 5'b01011, 5'b00111
  };

  logic [4:0] example_check;

  always_comb begin
    example_check = '0;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      if (data[bit_index]) begin
        example_check = example_check ^ EXAMPLE_COLUMN[bit_index];
      end
    end
  end

  always_comb begin
    // the encoded word keeps the data and stays inside the raw width
    assert ((enc_raw & DATA_MASK) == (data & DATA_MASK));
    assert ((enc_raw >> RAW_BITS) == '0);

    // clean, one flip and two flips
    assert (clean_class == CLASS_NONE && clean_syndrome == '0 && clean_data == (data & DATA_MASK));
    assert (single_class == CLASS_CORRECTED && single_syndrome == COLUMN[first_pos] &&
            single_data == (data & DATA_MASK));
    assert (double_class == CLASS_UNCORRECTABLE && double_data == (double_raw & DATA_MASK) &&
            (double_syndrome & ~SYND_MASK) == '0);

    if (DATA_BITS == 8) begin
      assert (enc_raw[12:8] == example_check);
    end

    cover (first_pos < POS_W'(DATA_BITS) && second_pos < POS_W'(DATA_BITS));
    cover (first_pos >= POS_W'(DATA_BITS) && second_pos >= POS_W'(DATA_BITS));
    cover (first_pos == POS_W'(RAW_BITS - 1) && second_pos == '0);
  end

endmodule
