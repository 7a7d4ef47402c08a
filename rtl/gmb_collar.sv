module gmb_collar
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter bit SAFETY = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic win_rst_n,
    input logic func_rst_n,

    input logic wrap_collar_hold,
    input logic win_req,
    input logic win_gnt,
    input gmb_win_down_t win_collar,
    output gmb_win_up_t collar_win,
    output logic collar_wrap_win_stall,

    input logic wrap_collar_run_en,
    input logic wrap_collar_run_clear,
    input logic wrap_collar_abort,
    input logic wrap_collar_finish,
    output logic collar_wrap_test_mode,
    input gmb_ecc_mode_e wrap_collar_ecc_mode,
    output gmb_ecc_event_t collar_wrap_ecc_event,

    input logic lane_collar_ce,
    input logic lane_collar_we,
    input logic [ADDR_W-1:0] lane_collar_addr,
    input logic [DATA_W-1:0] lane_collar_wdata,
    input logic [DATA_W-1:0] lane_collar_inject,
    input logic lane_collar_re,
    input logic [ADDR_W-1:0] lane_collar_raddr,
    input logic lane_collar_pop,
    output logic [DATA_W-1:0] collar_lane_rdata,
    output logic [SYND_W-1:0] collar_lane_syndrome,
    output gmb_ecc_class_e collar_lane_class,

    input logic func_ce,
    input logic func_we,
    input logic [ADDR_W-1:0] func_addr,
    input logic [DATA_W-1:0] func_wdata,
    input logic [DATA_W-1:0] func_mask,
    input logic func_re,
    input logic [ADDR_W-1:0] func_raddr,
    output logic [DATA_W-1:0] func_rdata,
    output logic func_ecc_corrected,
    output logic func_ecc_uncorrectable,
    output logic func_stall,

    output logic mem_ce,
    output logic mem_we,
    output logic [ADDR_W-1:0] mem_addr,
    output logic [DATA_W-1:0] mem_wdata,
    output logic [DATA_W-1:0] mem_mask,
    output logic mem_re,
    output logic [ADDR_W-1:0] mem_raddr,
    input logic [DATA_W-1:0] mem_rdata
);

  localparam int unsigned READ_LAT = (CFG.read_latency == 2'd2) ? 2 : 1;
  localparam int unsigned WIDTH = (CFG.width == '0) ? 1 : int'(CFG.width);
  localparam int unsigned ADDR_BITS = clog2_min1(int'(CFG.depth));
  localparam logic [DATA_W-1:0] WIDTH_MASK = DATA_W'({WIDTH{1'b1}});
  localparam logic [ADDR_W-1:0] ADDR_MASK = ADDR_W'({ADDR_BITS{1'b1}});
  localparam bit TWO_PORT = cfg_two_port(CFG);
  localparam bit ECC = cfg_ecc(CFG);
  localparam int unsigned DATA_BITS = int'(CFG.data_width);
  localparam int unsigned CHECK_BITS = ecc_check_bits(DATA_BITS);
  localparam int unsigned CLASS_W = $bits(gmb_ecc_class_e);
  // the decode register of an ecc entry is one more stage of the test path's read latency
  localparam int unsigned TEST_LAT = cfg_test_latency(CFG);
  // one word per read that can be in the macro or waiting for its run cycle, with one spare
  localparam int unsigned RETURN_DEPTH = TEST_LAT + 1;
  localparam int unsigned RETURN_W = ECC ? WIDTH + CHECK_BITS + CLASS_W : WIDTH;
  localparam int unsigned RETURN_PTR_W = clog2_min1(RETURN_DEPTH);
  localparam int unsigned RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);

  logic test_mode_q;
  logic test_wait_q;
  logic flush;

  logic win_open;
  logic win_hold;
  logic win_stall_q;
  logic win_stall;

  logic test_valid_q;
  logic test_ce;
  logic test_we_q;
  logic [ADDR_W-1:0] test_addr_q;
  logic [DATA_W-1:0] test_wdata_q;
  logic [DATA_W-1:0] test_inject_q;
  logic test_write_ce;
  logic test_read_valid_q;
  logic [ADDR_W-1:0] test_raddr_q;
  logic test_re;
  logic win_write_ce;

  logic [DATA_W-1:0] func_write_mask;

  logic [TEST_LAT-1:0] read_pend_q;
  logic [RETURN_W-1:0] return_in;
  logic return_valid;
  logic return_bypass;
  logic return_push;
  logic return_pop;
  logic [(2**RETURN_PTR_W)-1:0][RETURN_W-1:0] return_q;
  logic [RETURN_PTR_W-1:0] return_wr_ptr_q;
  logic [RETURN_PTR_W-1:0] return_rd_ptr_q;
  logic [RETURN_COUNT_W-1:0] return_count_q;
  logic [RETURN_W-1:0] return_word;

  assign flush = wrap_collar_run_clear | wrap_collar_abort;

  // test mode, entered once no online window holds the macro
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_mode_q <= 1'b0;
    end else if (wrap_collar_abort || wrap_collar_finish) begin
      test_mode_q <= 1'b0;
    end else if ((wrap_collar_run_clear || test_wait_q) && !win_hold) begin
      test_mode_q <= 1'b1;
    end
  end

  assign collar_wrap_test_mode = test_mode_q;
  assign func_stall = test_mode_q | test_wait_q | win_stall | wrap_collar_hold;
  assign collar_wrap_win_stall = win_stall;

  // Online window. The stall follows win_req and win_gnt as registered where it enters,
  // as the engine sees it, while the window bus, LINK_STAGES behind the engine, opens
  // inside the stall and closes with it at the latest. The window flops are on win_rst_n
  // so that a window outlives either reset.
  if (SAFETY) begin : g_window
    logic win_gnt_q;
    logic [READ_LAT-1:0] win_read_q;

    assign win_open  = win_collar.open;
    assign win_hold  = win_req & (win_gnt_q | win_stall_q);
    assign win_stall = win_stall_q & win_req;

    always_ff @(posedge clk or negedge win_rst_n) begin
      if (!win_rst_n) begin
        win_gnt_q   <= 1'b0;
        win_stall_q <= 1'b0;
        win_read_q  <= '0;
      end else begin
        win_gnt_q     <= win_gnt;
        win_stall_q   <= win_hold;
        win_read_q[0] <= win_open & win_collar.ce & ~win_collar.we;
        for (int unsigned stage = 1; stage < READ_LAT; stage++) begin
          win_read_q[stage] <= win_read_q[stage-1];
        end
      end
    end

    // a run cleared during a window waits for its release to enter test mode
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        test_wait_q <= 1'b0;
      end else if (wrap_collar_abort || wrap_collar_finish || !win_hold) begin
        test_wait_q <= 1'b0;
      end else if (wrap_collar_run_clear) begin
        test_wait_q <= 1'b1;
      end
    end

    assign collar_win.rdata = win_read_q[READ_LAT-1] ? DATA_W'(mem_rdata[WIDTH-1:0]) : '0;
  end else begin : g_no_window
    logic unused_win;

    assign unused_win = ^{win_rst_n, win_req, win_gnt, win_collar, win_stall_q};
    assign win_open = 1'b0;
    assign win_hold = 1'b0;
    assign win_stall_q = 1'b0;
    assign win_stall = 1'b0;
    assign test_wait_q = 1'b0;
    assign collar_win = '0;
  end

  // Test port. An operation issued in run cycle i is held here and reaches the macro in
  // the next run cycle, so the macro sees test operations only in run cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_valid_q <= 1'b0;
    end else if (flush) begin
      test_valid_q <= 1'b0;
    end else if (wrap_collar_run_en) begin
      test_valid_q <= lane_collar_ce;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_collar_ce) begin
      test_we_q <= lane_collar_we;
    end
    if (lane_collar_ce && (lane_collar_we || !TWO_PORT)) begin
      test_addr_q <= lane_collar_addr & ADDR_MASK;
    end
    if (lane_collar_ce && lane_collar_we) begin
      test_wdata_q <= lane_collar_wdata & WIDTH_MASK;
    end
  end

  assign test_ce = test_valid_q & wrap_collar_run_en;

  // Read port of a two-port macro. Every test read goes here, an operation read as well as
  // a concurrent read, and is held like the write for the next run cycle.
  if (TWO_PORT) begin : g_two_port
    logic test_read;

    assign test_read = (lane_collar_ce & ~lane_collar_we) | lane_collar_re;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        test_read_valid_q <= 1'b0;
      end else if (flush) begin
        test_read_valid_q <= 1'b0;
      end else if (wrap_collar_run_en) begin
        test_read_valid_q <= test_read;
      end
    end

    always_ff @(posedge clk) begin
      if (test_read) begin
        test_raddr_q <= (lane_collar_re ? lane_collar_raddr : lane_collar_addr) & ADDR_MASK;
      end
    end

    assign test_re = test_read_valid_q & wrap_collar_run_en;
    assign test_write_ce = test_ce & test_we_q;
    assign win_write_ce = win_collar.ce & win_collar.we;

    always_comb begin
      if (win_open) begin
        mem_re = win_collar.ce & ~win_collar.we;
        mem_raddr = win_collar.addr & ADDR_MASK;
      end else if (!func_stall) begin
        mem_re = func_re;
        mem_raddr = func_raddr & ADDR_MASK;
      end else begin
        mem_re = test_re;
        mem_raddr = test_raddr_q;
      end
    end
  end else begin : g_one_port
    logic unused_read_port;

    // no read port, the checker still sees its test flops at 0
    assign test_read_valid_q = 1'b0;
    assign test_raddr_q = '0;
    assign unused_read_port = ^{
        lane_collar_re, lane_collar_raddr, func_re, func_raddr, test_read_valid_q, test_raddr_q
    };
    assign test_re = test_ce & ~test_we_q;
    assign test_write_ce = test_ce;
    assign win_write_ce = win_collar.ce;
    assign mem_re = 1'b0;
    assign mem_raddr = '0;
  end

  // write port mux, the only port of a single-port macro; the data follow below
  always_comb begin
    if (win_open) begin
      mem_ce   = win_write_ce;
      mem_we   = win_collar.we;
      mem_addr = win_collar.addr & ADDR_MASK;
      mem_mask = WIDTH_MASK;
    end else if (func_stall) begin
      mem_ce   = test_write_ce;
      mem_we   = test_we_q;
      mem_addr = test_addr_q;
      mem_mask = WIDTH_MASK;
    end else begin
      mem_ce   = func_ce;
      mem_we   = func_we;
      mem_addr = func_addr & ADDR_MASK;
      mem_mask = func_write_mask;
    end
  end

  // Code of an ECC entry. One encoder and one decoder serve the owner and the test, while the
  // window bus keeps raw words.
  if (ECC) begin : g_code
    logic test_raw;
    logic [DATA_W-1:0] encode_data;
    logic [DATA_W-1:0] encode_word;
    logic code_select;
    logic [DATA_W-1:0] code_other;
    logic return_raw;
    logic [DATA_W-1:0] decode_data;
    logic [SYND_W-1:0] decode_syndrome;
    gmb_ecc_class_e decode_class;
    logic [WIDTH-1:0] decode_data_q;
    logic [CHECK_BITS-1:0] decode_syndrome_q;
    gmb_ecc_class_e syndrome_class;
    logic func_read;
    logic func_collision;
    logic func_read_now;
    logic [ADDR_BITS-1:0] func_read_addr;
    logic [TEST_LAT-1:0] func_read_q;
    logic [TEST_LAT-1:0][ADDR_BITS-1:0] func_read_addr_q;
    logic unused_code;

    // syndromes of a single flipped raw bit
    localparam logic [(2**SYND_W)-1:0] CORRECTABLE = correctable_syndromes(DATA_BITS, WIDTH);

    if (WIDTH != DATA_BITS + CHECK_BITS) begin : g_bad_width
      $error(
          "ecc entry of %0d data bits needs a width of %0d, not %0d",
          DATA_BITS,
          DATA_BITS + CHECK_BITS,
          WIDTH
      );
    end

    assign test_raw = wrap_collar_ecc_mode == ECC_RAW;

    always_ff @(posedge clk) begin
      if (lane_collar_ce && lane_collar_we) begin
        test_inject_q <= lane_collar_inject & WIDTH_MASK;
      end
    end

    // write data
    assign encode_data = func_stall ? test_wdata_q : func_wdata;

    gmb_ecc_enc #(
        .DATA_BITS(DATA_BITS)
    ) u_enc (
        .data(encode_data),
        .enc_raw(encode_word)
    );

    // The owner's data reach the pins through the encoder and two gates. Every other source
    // of the word arrives early, so it is folded into one operand of the last XOR.
    assign code_select = ~win_open & ~(func_stall & test_raw);

    always_comb begin
      if (win_open) begin
        code_other = win_collar.wdata & WIDTH_MASK;
      end else if (func_stall) begin
        code_other = test_raw ? test_wdata_q : test_inject_q;
      end else begin
        code_other = '0;
      end
    end

    assign mem_wdata = (encode_word & {DATA_W{code_select}}) ^ code_other;
    assign func_write_mask = WIDTH_MASK;

    // decode register
    gmb_ecc_dec #(
        .DATA_BITS(DATA_BITS)
    ) u_dec (
        .raw(mem_rdata),
        .dec_data(decode_data),
        .dec_syndrome(decode_syndrome),
        .dec_class(decode_class)
    );

    // Raw mode bypasses the correction for test reads only, because an owner's read that
    // returns at the start of a run must still be corrected.
    assign return_raw = test_raw & read_pend_q[READ_LAT-1];

    always_ff @(posedge clk) begin
      decode_data_q <= return_raw ? mem_rdata[WIDTH-1:0] : decode_data[WIDTH-1:0];
      decode_syndrome_q <= return_raw ? '0 : decode_syndrome[CHECK_BITS-1:0];
    end

    // The class is taken from the registered syndrome, not registered itself. After the
    // syndrome tree, the match against every column does not fit ahead of the register at
    // D = 135, and a syndrome of 0 (raw mode included) still gives class none.
    always_comb begin
      if (decode_syndrome_q == '0) begin
        syndrome_class = CLASS_NONE;
      end else if (CORRECTABLE[SYND_W'(decode_syndrome_q)]) begin
        syndrome_class = CLASS_CORRECTED;
      end else begin
        syndrome_class = CLASS_UNCORRECTABLE;
      end
    end

    assign return_in = {syndrome_class, decode_syndrome_q, decode_data_q};
    assign collar_lane_syndrome = SYND_W'(return_word[WIDTH+:CHECK_BITS]);
    assign collar_lane_class = gmb_ecc_class_e'(return_word[WIDTH+CHECK_BITS+:CLASS_W]);
    assign func_rdata = DATA_W'(decode_data_q);

    // owner's reads
    if (TWO_PORT) begin : g_read_port
      assign func_read = func_re;
      assign func_read_addr = func_raddr[ADDR_BITS-1:0];
      assign func_collision = func_ce & func_we &
          ((func_raddr & ADDR_MASK) == (func_addr & ADDR_MASK));
    end else begin : g_shared_port
      assign func_read = func_ce & ~func_we;
      assign func_read_addr = func_addr[ADDR_BITS-1:0];
      assign func_collision = 1'b0;
    end

    assign func_read_now = ~func_stall & func_read & ~func_collision;

    // The flags follow the functional reset alone, so a run's rst_n loses no owner's read.
    always_ff @(posedge clk or negedge func_rst_n) begin
      if (!func_rst_n) begin
        func_read_q <= '0;
      end else begin
        func_read_q[0] <= func_read_now;
        for (int unsigned stage = 1; stage < TEST_LAT; stage++) begin
          func_read_q[stage] <= func_read_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (func_read_now) begin
        func_read_addr_q[0] <= func_read_addr;
      end
      for (int unsigned stage = 1; stage < TEST_LAT; stage++) begin
        if (func_read_q[stage-1]) begin
          func_read_addr_q[stage] <= func_read_addr_q[stage-1];
        end
      end
    end

    assign func_ecc_corrected = func_read_q[TEST_LAT-1] & (syndrome_class == CLASS_CORRECTED);
    assign func_ecc_uncorrectable = func_read_q[TEST_LAT-1] &
        (syndrome_class == CLASS_UNCORRECTABLE);

    always_comb begin
      collar_wrap_ecc_event = '0;
      if (func_ecc_corrected || func_ecc_uncorrectable) begin
        collar_wrap_ecc_event.valid = 1'b1;
        collar_wrap_ecc_event.uncorrectable = func_ecc_uncorrectable;
        collar_wrap_ecc_event.addr = ADDR_W'(func_read_addr_q[TEST_LAT-1]);
        collar_wrap_ecc_event.syndrome = SYND_W'(decode_syndrome_q);
      end
    end

    assign unused_code = ^{func_mask, decode_data, decode_syndrome, decode_class};
  end else begin : g_no_code
    logic unused_code;

    assign unused_code = ^{func_rst_n, wrap_collar_ecc_mode, lane_collar_inject, test_inject_q};
    assign test_inject_q = '0;
    assign func_write_mask = func_mask & WIDTH_MASK;

    always_comb begin
      if (win_open) begin
        mem_wdata = win_collar.wdata & WIDTH_MASK;
      end else if (func_stall) begin
        mem_wdata = test_wdata_q;
      end else begin
        mem_wdata = func_wdata & WIDTH_MASK;
      end
    end
    assign func_rdata = mem_rdata & WIDTH_MASK;
    assign return_in = mem_rdata[WIDTH-1:0];
    assign collar_lane_syndrome = '0;
    assign collar_lane_class = CLASS_NONE;
    assign func_ecc_corrected = 1'b0;
    assign func_ecc_uncorrectable = 1'b0;
    assign collar_wrap_ecc_event = '0;
  end

  // read return, clk time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pend_q <= '0;
    end else if (flush) begin
      read_pend_q <= '0;
    end else begin
      read_pend_q[0] <= test_mode_q & test_re;
      for (int unsigned stage = 1; stage < TEST_LAT; stage++) begin
        read_pend_q[stage] <= read_pend_q[stage-1];
      end
    end
  end

  assign return_valid = read_pend_q[TEST_LAT-1];
  assign return_pop = lane_collar_pop & ~flush;
  // a word that arrives in the run cycle that takes it goes straight to the lane
  assign return_bypass = return_pop & (return_count_q == '0);
  assign return_push = return_valid & ~return_bypass & ~flush;

  always_ff @(posedge clk) begin
    if (return_push) begin
      return_q[return_wr_ptr_q] <= return_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_wr_ptr_q <= '0;
      return_rd_ptr_q <= '0;
      return_count_q  <= '0;
    end else if (flush) begin
      return_wr_ptr_q <= '0;
      return_rd_ptr_q <= '0;
      return_count_q  <= '0;
    end else begin
      if (return_push) begin
        return_wr_ptr_q <= (return_wr_ptr_q == RETURN_PTR_W'(RETURN_DEPTH - 1)) ?
            '0 : return_wr_ptr_q + 1'b1;
      end
      if (return_pop && !return_bypass) begin
        return_rd_ptr_q <= (return_rd_ptr_q == RETURN_PTR_W'(RETURN_DEPTH - 1)) ?
            '0 : return_rd_ptr_q + 1'b1;
      end
      if (return_push && !(return_pop && !return_bypass)) begin
        return_count_q <= return_count_q + 1'b1;
      end else if (!return_push && return_pop && !return_bypass) begin
        return_count_q <= return_count_q - 1'b1;
      end
    end
  end

  assign return_word = (return_count_q == '0) ? return_in : return_q[return_rd_ptr_q];
  assign collar_lane_rdata = DATA_W'(return_word[WIDTH-1:0]);

  function automatic logic [(2**SYND_W)-1:0] correctable_syndromes(int unsigned data_bits,
                                                                   int unsigned raw_bits);
    logic [(2**SYND_W)-1:0] columns = '0;
    for (int unsigned bit_index = 0; bit_index < raw_bits; bit_index++) begin
      columns[ecc_column(data_bits, bit_index)] = 1'b1;
    end
    return columns;
  endfunction

endmodule
