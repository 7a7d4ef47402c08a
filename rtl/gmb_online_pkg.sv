package gmb_online_pkg;

  import gmb_pkg::*;

  // window buffer and signatures
  localparam int unsigned BUF_ADDR_W = $clog2(WINDOW_MAX);
  localparam int unsigned SIG_W = 32;
  localparam int unsigned SIG_CHUNKS = (DATA_W + SIG_W - 1) / SIG_W;
  localparam logic [SIG_W-1:0] SIG_SEED = 32'hFFFF_FFFF;
  localparam logic [SIG_W-1:0] SIG_POLY = 32'h04C1_1DB7;
  localparam int unsigned READ_ELEMS = 5;

  // the prediction pass, the five elements of transparent March C- and the write-back
  typedef enum logic [2:0] {
    PHASE_PREDICT = 3'd0,
    PHASE_ELEM0   = 3'd1,
    PHASE_ELEM1   = 3'd2,
    PHASE_ELEM2   = 3'd3,
    PHASE_ELEM3   = 3'd4,
    PHASE_ELEM4   = 3'd5,
    PHASE_RESTORE = 3'd6
  } online_phase_e;

  // one window operation as the sequencer holds it
  typedef struct packed {
    logic valid;
    online_phase_e phase;
    logic write;
    logic [BUF_ADDR_W-1:0] index;
    logic [WIN_POS_W-1:0] pos;
    logic first;
    logic last;
  } online_op_t;

  // follows a read to its data; first and last mark the element's first and last read
  typedef struct packed {
    logic valid;
    online_phase_e phase;
    logic [BUF_ADDR_W-1:0] index;
    logic first;
    logic last;
  } online_tag_t;

  function automatic logic phase_down(online_phase_e phase);
    return (phase == PHASE_ELEM2) || (phase == PHASE_ELEM3);
  endfunction

  function automatic logic phase_writes(online_phase_e phase);
    return (phase != PHASE_PREDICT) && (phase != PHASE_ELEM4);
  endfunction

  // a reads the buffered word, ~a its complement
  function automatic logic phase_read_inv(online_phase_e phase);
    return (phase == PHASE_ELEM1) || (phase == PHASE_ELEM3);
  endfunction

  function automatic logic phase_write_inv(online_phase_e phase);
    return (phase == PHASE_ELEM0) || (phase == PHASE_ELEM2);
  endfunction

  function automatic logic [ELEM_IDX_W-1:0] phase_elem(online_phase_e phase);
    return ELEM_IDX_W'(phase) - ELEM_IDX_W'(1);
  endfunction

  // read word folded to the signature width
  function automatic logic [SIG_W-1:0] sig_fold(logic [DATA_W-1:0] word);
    logic [SIG_CHUNKS*SIG_W-1:0] padded;
    logic [SIG_W-1:0] folded;
    padded = (SIG_CHUNKS * SIG_W)'(word);
    folded = '0;
    for (int unsigned chunk = 0; chunk < SIG_CHUNKS; chunk++) begin
      folded = folded ^ padded[chunk*SIG_W+:SIG_W];
    end
    return folded;
  endfunction

  // one MISR step on the CRC-32 polynomial
  function automatic logic [SIG_W-1:0] sig_step(logic [SIG_W-1:0] state, logic [SIG_W-1:0] folded);
    return {state[SIG_W-2:0], 1'b0} ^ (state[SIG_W-1] ? SIG_POLY : '0) ^ folded;
  endfunction

  // window position (physical row pos / M, column select pos mod M) to the pin address
  function automatic logic [ADDR_W-1:0] win_addr(
      logic [COL_MUX_LOG2_W-1:0] col_bits, gmb_scramble_t scramble, logic [WIN_POS_W-1:0] pos);
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [ROW_W-1:0] logical_row;
    logic [COL_W-1:0] logical_col;
    row = ROW_W'(pos >> col_bits);
    col = COL_W'(pos) & COL_W'((1 << col_bits) - 1);
    logical_row = row;
    logical_col = '0;
    for (int unsigned bit_index = 0; bit_index < SCR_ROW_BITS_MAX; bit_index++) begin
      if (bit_index < int'(scramble.row_bits)) begin
        logical_row[bit_index] = row[{1'b0, scramble.row_sel[bit_index]}] ^
            scramble.row_inv[bit_index];
      end
    end
    for (int unsigned bit_index = 0; bit_index < COL_W; bit_index++) begin
      if (bit_index < int'(col_bits)) begin
        logical_col[bit_index] = col[scramble.col_sel[bit_index]] ^ scramble.col_inv[bit_index];
      end
    end
    return (ADDR_W'(logical_row) << col_bits) | ADDR_W'(logical_col);
  endfunction

endpackage
