module gmb_ecc_dec_chk
  import gmb_pkg::*;
#(
    parameter int unsigned DATA_BITS = ECC_DATA_MIN
) (
    input logic [DATA_W-1:0] raw,
    input logic [DATA_W-1:0] dec_data,
    input logic [SYND_W-1:0] dec_syndrome,
    input gmb_ecc_class_e dec_class
);

  localparam int unsigned CHECK_BITS = ecc_check_bits(DATA_BITS);
  localparam int unsigned RAW_BITS = DATA_BITS + CHECK_BITS;
  localparam logic [DATA_W-1:0] DATA_MASK = {DATA_W{1'b1}} >> (DATA_W - DATA_BITS);
  localparam logic [DATA_W-1:0] RAW_MASK = {DATA_W{1'b1}} >> (DATA_W - RAW_BITS);
  localparam logic [SYND_W-1:0] SYND_MASK = {SYND_W{1'b1}} >> (SYND_W - CHECK_BITS);

  typedef logic [DATA_W-1:0][SYND_W-1:0] column_t;

  function automatic column_t columns();
    column_t matrix = '0;
    for (int unsigned bit_index = 0; bit_index < RAW_BITS; bit_index++) begin
      matrix[bit_index] = ecc_column(DATA_BITS, bit_index);
    end
    return matrix;
  endfunction

  localparam column_t COLUMN = columns();

  logic [DATA_W-1:0] data_change;
  logic change_one_hot;
  logic change_matches;
  logic syndrome_one_hot;

  assign data_change = dec_data ^ (raw & DATA_MASK);
  assign change_one_hot = $onehot(data_change);
  assign syndrome_one_hot = $onehot(dec_syndrome);

  always_comb begin
    change_matches = 1'b0;
    for (int unsigned bit_index = 0; bit_index < DATA_BITS; bit_index++) begin
      if (data_change[bit_index] && dec_syndrome == COLUMN[bit_index]) begin
        change_matches = 1'b1;
      end
    end
  end

  // The codec has no clock, so the checks are final deferred assertions on the values that
  // settle in each time step. A raw word with an unknown bit is not checked.
  always_comb begin
    if (!$isunknown(raw & RAW_MASK)) begin
      dec_unused_zero :
      assert final ((dec_data & ~DATA_MASK) == '0 && (dec_syndrome & ~SYND_MASK) == '0)
      else $error("ecc decoder drove bits above its data or syndrome");

      dec_class_known :
      assert final (dec_class inside {CLASS_NONE, CLASS_CORRECTED, CLASS_UNCORRECTABLE})
      else $error("ecc decoder gave class %0d", dec_class);

      dec_none :
      assert final ((dec_class == CLASS_NONE) == (dec_syndrome == '0))
      else $error("ecc class %s with syndrome %h", dec_class.name(), dec_syndrome);

      // only a corrected word differs from the read data, in the one bit its syndrome names
      dec_data_as_read :
      assert final (dec_class == CLASS_CORRECTED || data_change == '0)
      else $error("ecc class %s changed the data by %h", dec_class.name(), data_change);

      dec_corrected :
      assert final (dec_class != CLASS_CORRECTED ||
                    (change_one_hot && change_matches) || (data_change == '0 && syndrome_one_hot))
      else $error("ecc correction by %h does not match syndrome %h", data_change, dec_syndrome);
    end
  end

endmodule
