module gmb_ecc_dec
  import gmb_pkg::*;
#(
    parameter int unsigned DATA_BITS = ECC_DATA_MIN
) (
    input logic [DATA_W-1:0] raw,
    output logic [DATA_W-1:0] dec_data,
    output logic [SYND_W-1:0] dec_syndrome,
    output gmb_ecc_class_e dec_class
);

  localparam int unsigned CHECK_BITS = ecc_check_bits(DATA_BITS);
  localparam int unsigned RAW_BITS = DATA_BITS + CHECK_BITS;
  localparam logic [DATA_W-1:0] DATA_MASK = {DATA_W{1'b1}} >> (DATA_W - DATA_BITS);

  typedef logic [DATA_W-1:0][SYND_W-1:0] column_t;
  typedef logic [SYND_W-1:0][DATA_W-1:0] row_mask_t;

  if (DATA_BITS < ECC_DATA_MIN || DATA_BITS > ECC_DATA_MAX) begin : g_bad_width
    $error("ecc data width %0d is outside %0d to %0d", DATA_BITS, ECC_DATA_MIN, ECC_DATA_MAX);
  end

  // check-matrix columns of the raw bits and the raw bits under each syndrome bit
  function automatic column_t columns();
    column_t matrix = '0;
    for (int unsigned bit_index = 0; bit_index < RAW_BITS; bit_index++) begin
      matrix[bit_index] = ecc_column(DATA_BITS, bit_index);
    end
    return matrix;
  endfunction

  localparam column_t COLUMN = columns();

  function automatic row_mask_t row_masks();
    row_mask_t masks = '0;
    for (int unsigned bit_index = 0; bit_index < RAW_BITS; bit_index++) begin
      for (int unsigned check = 0; check < CHECK_BITS; check++) begin
        masks[check][bit_index] = COLUMN[bit_index][check];
      end
    end
    return masks;
  endfunction

  localparam row_mask_t ROW_MASK = row_masks();

  logic [CHECK_BITS-1:0] syndrome;
  logic [DATA_W-1:0] data_flip;
  logic [CHECK_BITS-1:0] check_flip;
  logic corrected;

  // syndrome
  for (genvar check = 0; check < CHECK_BITS; check++) begin : g_syndrome
    assign syndrome[check] = ^(raw & ROW_MASK[check]);
  end

  // single error position
  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_data_flip
    if (bit_index < DATA_BITS) begin : g_used
      assign data_flip[bit_index] = syndrome == COLUMN[bit_index][CHECK_BITS-1:0];
    end else begin : g_unused
      assign data_flip[bit_index] = 1'b0;
    end
  end

  for (genvar check = 0; check < CHECK_BITS; check++) begin : g_check_flip
    assign check_flip[check] = syndrome == (CHECK_BITS'(1) << check);
  end

  assign corrected = |data_flip || |check_flip;

  assign dec_data = (raw & DATA_MASK) ^ data_flip;
  assign dec_syndrome = SYND_W'(syndrome);

  always_comb begin
    if (syndrome == '0) begin
      dec_class = CLASS_NONE;
    end else if (corrected) begin
      dec_class = CLASS_CORRECTED;
    end else begin
      dec_class = CLASS_UNCORRECTABLE;
    end
  end

endmodule
