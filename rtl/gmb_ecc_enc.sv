module gmb_ecc_enc
  import gmb_pkg::*;
#(
    parameter int unsigned DATA_BITS = ECC_DATA_MIN
) (
    input  logic [DATA_W-1:0] data,
    output logic [DATA_W-1:0] enc_raw
);

  localparam int unsigned CHECK_BITS = ecc_check_bits(DATA_BITS);
  localparam logic [DATA_W-1:0] DATA_MASK = {DATA_W{1'b1}} >> (DATA_W - DATA_BITS);

  typedef logic [SYND_W-1:0][DATA_W-1:0] check_mask_t;

  if (DATA_BITS < ECC_DATA_MIN || DATA_BITS > ECC_DATA_MAX) begin : g_bad_width
    $error("ecc data width %0d is outside %0d to %0d", DATA_BITS, ECC_DATA_MIN, ECC_DATA_MAX);
  end

  // data bits under each check bit, from the columns of the check matrix
  function automatic check_mask_t check_masks();
    check_mask_t masks = '0;
    logic [SYND_W-1:0] column;
    for (int unsigned bit_index = 0; bit_index < DATA_BITS; bit_index++) begin
      column = ecc_column(DATA_BITS, bit_index);
      for (int unsigned check = 0; check < CHECK_BITS; check++) begin
        masks[check][bit_index] = column[check];
      end
    end
    return masks;
  endfunction

  localparam check_mask_t CHECK_MASK = check_masks();

  logic [DATA_W-1:0] data_used;
  logic [CHECK_BITS-1:0] check_bits;

  assign data_used = data & DATA_MASK;

  for (genvar index = 0; index < CHECK_BITS; index++) begin : g_check
    assign check_bits[index] = ^(data_used & CHECK_MASK[index]);
  end

  assign enc_raw = data_used | (DATA_W'(check_bits) << DATA_BITS);

endmodule
