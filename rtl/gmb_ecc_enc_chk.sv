module gmb_ecc_enc_chk
  import gmb_pkg::*;
#(
    parameter int unsigned DATA_BITS = ECC_DATA_MIN
) (
    input logic [DATA_W-1:0] data,
    input logic [DATA_W-1:0] enc_raw
);

  localparam int unsigned CHECK_BITS = ecc_check_bits(DATA_BITS);
  localparam int unsigned RAW_BITS = DATA_BITS + CHECK_BITS;
  localparam logic [DATA_W-1:0] DATA_MASK = {DATA_W{1'b1}} >> (DATA_W - DATA_BITS);
  localparam logic [DATA_W-1:0] RAW_MASK = {DATA_W{1'b1}} >> (DATA_W - RAW_BITS);
  localparam int unsigned PICK_W = 8;
  localparam int unsigned REDUCE_W = PICK_W + 8;

  typedef logic [DATA_W-1:0][SYND_W-1:0] column_t;

  function automatic column_t columns();
    column_t matrix = '0;
    for (int unsigned bit_index = 0; bit_index < RAW_BITS; bit_index++) begin
      matrix[bit_index] = ecc_column(DATA_BITS, bit_index);
    end
    return matrix;
  endfunction

  localparam column_t COLUMN = columns();

  // value mod modulus by restoring subtraction of the shifted modulus, without a divide
  function automatic logic [PICK_W-1:0] reduce(logic [PICK_W-1:0] value,
                                               logic [PICK_W-1:0] modulus);
    logic [REDUCE_W-1:0] rest = REDUCE_W'(value);
    for (int shift = PICK_W - 1; shift >= 0; shift--) begin
      if (rest >= (REDUCE_W'(modulus) << shift)) begin
        rest = rest - (REDUCE_W'(modulus) << shift);
      end
    end
    return PICK_W'(rest);
  endfunction

  // Flip positions follow the data, so every encoded word also checks one single and one
  // double error. The first is the low data byte mod W. The second is the next byte (the
  // low byte with its nibbles swapped at 8 data bits) mod W - 1, stepped past the first.
  logic [PICK_W-1:0] first_pick;
  logic [PICK_W-1:0] second_pick;
  logic [PICK_W-1:0] first_pos;
  logic [PICK_W-1:0] second_pos;
  logic [DATA_W-1:0] single_raw;
  logic [DATA_W-1:0] double_raw;

  assign first_pick = data[PICK_W-1:0];
  if (DATA_BITS >= 2 * PICK_W) begin : g_second_byte
    assign second_pick = data[2*PICK_W-1:PICK_W];
  end else begin : g_nibble_swap
    assign second_pick = {data[PICK_W/2-1:0], data[PICK_W-1:PICK_W/2]};
  end

  always_comb begin
    first_pos  = reduce(first_pick, PICK_W'(RAW_BITS));
    second_pos = reduce(second_pick, PICK_W'(RAW_BITS - 1));
    if (second_pos >= first_pos) begin
      second_pos = second_pos + 1'b1;
    end
  end

  assign single_raw = enc_raw ^ (DATA_W'(1) << first_pos);
  assign double_raw = single_raw ^ (DATA_W'(1) << second_pos);

  // own decoders on the clean and the flipped words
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

  // output rules of every decoder, which a bind cannot reach under this bound checker
  gmb_ecc_dec_chk #(
      .DATA_BITS(DATA_BITS)
  ) u_clean_dec_chk (
      .raw(enc_raw),
      .dec_data(clean_data),
      .dec_syndrome(clean_syndrome),
      .dec_class(clean_class)
  );

  gmb_ecc_dec_chk #(
      .DATA_BITS(DATA_BITS)
  ) u_single_dec_chk (
      .raw(single_raw),
      .dec_data(single_data),
      .dec_syndrome(single_syndrome),
      .dec_class(single_class)
  );

  gmb_ecc_dec_chk #(
      .DATA_BITS(DATA_BITS)
  ) u_double_dec_chk (
      .raw(double_raw),
      .dec_data(double_data),
      .dec_syndrome(double_syndrome),
      .dec_class(double_class)
  );

  // The codec has no clock, so the checks are final deferred assertions on the values that
  // settle in each time step. A data word with an unknown bit, as before reset, is not checked.
  always_comb begin
    if (!$isunknown(data & DATA_MASK)) begin
      enc_layout :
      assert final ((enc_raw & DATA_MASK) == (data & DATA_MASK) && (enc_raw & ~RAW_MASK) == '0)
      else $error("ecc encoder changed the data bits or drove bits above the raw word");

      enc_clean :
      assert final (clean_class == CLASS_NONE && clean_syndrome == '0 &&
                    clean_data == (data & DATA_MASK))
      else $error("encoded word %h decodes as class %s", enc_raw, clean_class.name());

      enc_single :
      assert final (single_class == CLASS_CORRECTED &&
                    single_syndrome == COLUMN[first_pos] &&
                    single_data == (data & DATA_MASK))
      else $error("raw bit %0d flipped decodes as class %s", first_pos, single_class.name());

      enc_double :
      assert final (double_class == CLASS_UNCORRECTABLE && double_syndrome != '0 &&
                    !(^double_syndrome) && double_data == (double_raw & DATA_MASK))
      else
        $error(
            "raw bits %0d and %0d flipped decode as class %s",
            first_pos,
            second_pos,
            double_class.name()
        );
    end
  end

  // check bits of the specification's worked example at 8 data bits, written out
  if (DATA_BITS == 8) begin : g_example
    localparam logic [7:0][4:0] EXAMPLE_COLUMN = {
      5'b11001, 5'b10110, 5'b10101, 5'b10011, 5'b01110, 5'b01101, 5'b01011, 5'b00111
    };

    logic [4:0] example_check;

    always_comb begin
      example_check = '0;
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        if (data[bit_index]) example_check = example_check ^ EXAMPLE_COLUMN[bit_index];
      end
    end

    always_comb begin
      if (!$isunknown(data[7:0])) begin
        enc_example :
        assert final (enc_raw[12:8] == example_check)
        else
          $error(
              "check bits %b of data %h differ from the worked example", enc_raw[12:8], data[7:0]
          );
      end
    end
  end

endmodule

bind gmb_ecc_enc gmb_ecc_enc_chk #(
    .DATA_BITS(DATA_BITS)
) u_ecc_enc_chk (
    .data(data),
    .enc_raw(enc_raw)
);
