module gmb_collar_chk
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    input logic win_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input logic func_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_on SYNCASYNCNET
    input logic run_en,
    input logic flush,
    input logic test_mode_q,
    input logic test_wait_q,
    input logic hold,
    input logic win_req,
    input logic win_gnt,
    input logic win_stall_q,
    input gmb_win_down_t win_collar,
    input logic test_valid_q,
    input logic test_we_q,
    input logic [ADDR_W-1:0] test_addr_q,
    input logic [DATA_W-1:0] test_wdata_q,
    input logic [DATA_W-1:0] test_inject_q,
    // verilator lint_off UNUSEDSIGNAL
    input gmb_ecc_mode_e ecc_mode,
    input logic test_read_valid_q,
    input logic [ADDR_W-1:0] test_raddr_q,
    input logic lane_collar_ce,
    input logic lane_collar_we,
    input logic [ADDR_W-1:0] lane_collar_addr,
    input logic lane_collar_re,
    input logic [ADDR_W-1:0] lane_collar_raddr,
    // verilator lint_on UNUSEDSIGNAL
    input logic func_ce,
    input logic func_we,
    input logic [ADDR_W-1:0] func_addr,
    input logic [DATA_W-1:0] func_wdata,
    // verilator lint_off UNUSEDSIGNAL
    input logic [DATA_W-1:0] func_mask,
    input logic func_re,
    input logic [ADDR_W-1:0] func_raddr,
    // verilator lint_on UNUSEDSIGNAL
    input logic [DATA_W-1:0] func_rdata,
    input logic func_ecc_corrected,
    input logic func_ecc_uncorrectable,
    input gmb_ecc_event_t ecc_event,
    input logic func_stall,
    input logic mem_ce,
    input logic mem_we,
    input logic [ADDR_W-1:0] mem_addr,
    input logic [DATA_W-1:0] mem_wdata,
    input logic [DATA_W-1:0] mem_mask,
    input logic mem_re,
    input logic [ADDR_W-1:0] mem_raddr,
    input logic [DATA_W-1:0] mem_rdata,
    input logic return_valid,
    input logic return_push,
    input logic return_pop,
    input logic return_bypass,
    input logic [3:0] return_count,
    // verilator lint_off UNUSEDSIGNAL
    input logic [DATA_W-1:0] lane_rdata,
    // verilator lint_on UNUSEDSIGNAL
    input logic [SYND_W-1:0] lane_syndrome,
    input gmb_ecc_class_e lane_class
);

  localparam int unsigned WIDTH = (CFG.width == '0) ? 1 : int'(CFG.width);
  localparam logic [DATA_W-1:0] WIDTH_MASK = DATA_W'({WIDTH{1'b1}});
  localparam int unsigned ADDR_BITS = clog2_min1(int'(CFG.depth));
  localparam logic [ADDR_W-1:0] ADDR_MASK = ADDR_W'({ADDR_BITS{1'b1}});
  localparam bit TWO_PORT = cfg_two_port(CFG);
  localparam bit ECC = cfg_ecc(CFG);
  localparam int unsigned DATA_BITS = int'(CFG.data_width);
  localparam int unsigned TEST_LAT = cfg_test_latency(CFG);
  localparam int unsigned RETURN_DEPTH = TEST_LAT + 1;

  // Words on the macro pins: an ECC entry encodes the owner's data and, outside raw mode, the
  // test's, then inverts the test's inject mask. The checker encodes with a function of its
  // own, because the encoder module carries a bound checker and a bind cannot reach below
  // this one.
  logic [DATA_W-1:0] test_word;
  logic [DATA_W-1:0] func_word;
  logic [DATA_W-1:0] func_word_mask;

  typedef logic [ECC_DATA_MAX-1:0][SYND_W-1:0] column_table_t;

  function automatic column_table_t column_table();
    column_table_t columns = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_BITS; bit_index++) begin
      columns[bit_index] = ecc_column(DATA_BITS, bit_index);
    end
    return columns;
  endfunction

  localparam column_table_t COLUMNS = ECC ? column_table() : '0;
  localparam int unsigned CHECK_BITS = ECC ? ecc_check_bits(DATA_BITS) : 0;

  // columns of every raw bit, check bits included
  typedef logic [DATA_W-1:0][SYND_W-1:0] raw_column_table_t;

  function automatic raw_column_table_t raw_column_table();
    raw_column_table_t columns = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_BITS + CHECK_BITS; bit_index++) begin
      columns[bit_index] = ecc_column(DATA_BITS, bit_index);
    end
    return columns;
  endfunction

  localparam raw_column_table_t RAW_COLUMNS = ECC ? raw_column_table() : '0;

  function automatic logic [SYND_W-1:0] syndrome_of(logic [DATA_W-1:0] raw);
    logic [SYND_W-1:0] syndrome;
    syndrome = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_BITS + CHECK_BITS; bit_index++) begin
      if (raw[bit_index]) syndrome = syndrome ^ RAW_COLUMNS[bit_index];
    end
    return syndrome;
  endfunction

  function automatic logic [DATA_W-1:0] encode(logic [DATA_W-1:0] data);
    logic [DATA_W-1:0] raw;
    logic [SYND_W-1:0] check;
    raw   = '0;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_BITS; bit_index++) begin
      raw[bit_index] = data[bit_index];
      if (data[bit_index]) check = check ^ COLUMNS[bit_index];
    end
    for (int unsigned index = 0; index < CHECK_BITS; index++) begin
      raw[DATA_BITS+index] = check[index];
    end
    return raw;
  endfunction

  if (ECC) begin : g_word
    logic [DATA_W-1:0] test_code;
    logic [DATA_W-1:0] func_code;

    assign test_code = encode(test_wdata_q);
    assign func_code = encode(func_wdata);

    assign test_word = (ecc_mode == ECC_RAW) ? test_wdata_q : test_code ^ test_inject_q;
    assign func_word = func_code;
    assign func_word_mask = WIDTH_MASK;
  end else begin : g_word_raw
    assign test_word = test_wdata_q;
    assign func_word = func_wdata & WIDTH_MASK;
    assign func_word_mask = func_mask & WIDTH_MASK;
  end

  // Isolation: in test mode the pins carry the test port only. Address and data are
  // compared only with chip enable, because the test port's data flops are not reset, and
  // the data of a read only once the test port has written them, since an unknown word
  // never equals itself on a four-state simulator. The write port of a two-port macro
  // takes test writes alone.
  assert property (@(posedge clk) disable iff (!rst_n)
      func_stall && !win_collar.open |->
      mem_ce == (test_valid_q && run_en && (test_we_q || !TWO_PORT)))
  else $error("functional chip enable reaches the macro pins in test mode");

  assert property (@(posedge clk) disable iff (!rst_n)
      func_stall && !win_collar.open && mem_ce |->
      mem_we == test_we_q && mem_addr == test_addr_q &&
      (mem_wdata == test_word || (!mem_we && $isunknown(
      test_wdata_q
  ))) && mem_mask == WIDTH_MASK)
  else $error("functional input reaches the macro pins in test mode");

  // the owner waits in test mode and in a granted window, and passes otherwise; a grant
  // counts a cycle after the owner drives it, while the request is up then
  logic win_gnt_q;
  logic win_held_q;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      win_gnt_q  <= 1'b0;
      win_held_q <= 1'b0;
    end else begin
      win_gnt_q  <= win_gnt;
      win_held_q <= win_req && (win_gnt_q || win_held_q);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) test_mode_q |-> func_stall)
  else $error("owner not stalled in test mode");

  assert property (@(posedge clk) disable iff (!win_rst_n) win_held_q && win_req |-> func_stall)
  else $error("owner not stalled while a window holds the macro");

  // Sampled at the falling edge, because a testbench that drives the functional pins at the
  // rising edge would otherwise be compared before the pass-through has settled. Checked
  // through rst_n alone as well, when an online window outlives the collar's reset.
  assert property (@(negedge clk) disable iff (!rst_n && !win_rst_n)
      !func_stall |-> mem_ce === func_ce && mem_we === func_we &&
      mem_addr === (func_addr & ADDR_MASK) && mem_wdata === func_word &&
      mem_mask === func_word_mask)
  else $error("functional pins do not pass to the macro");

  if (!ECC) begin : g_read_data
    assert property (@(posedge clk) func_rdata === (mem_rdata & WIDTH_MASK))
    else $error("functional read data does not follow the macro");
  end

  assert property (@(posedge clk) disable iff (!rst_n) lane_collar_ce |-> test_mode_q)
  else $error("test operation outside test mode");

  // one pin operation per issued operation, only in run cycles
  assert property (@(posedge clk) disable iff (!rst_n)
      func_stall && !win_collar.open && mem_ce |-> run_en)
  else $error("test chip enable outside a run cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      lane_collar_ce && !flush |=> test_valid_q && func_stall)
  else $error("issued operation not taken by the test port");

  assert property (@(posedge clk) disable iff (!rst_n)
      test_valid_q && !run_en && !flush |=> test_valid_q && $stable(
      test_addr_q
  ) && $stable(
      test_we_q
  ))
  else $error("held test operation lost while the run clock is stopped");

  assert property (@(posedge clk) disable iff (!rst_n)
      test_valid_q && run_en && !lane_collar_ce |=> !test_valid_q)
  else $error("test operation repeated");

  // online window: stall from the second cycle after the grant until the release, pins
  // from the window bus only while its open bit is set
  assert property (@(posedge clk) disable iff (!win_rst_n) win_req && win_gnt_q |=> win_stall_q)
  else $error("granted window does not stall the owner");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      win_stall_q |-> func_stall == (win_req || test_mode_q || test_wait_q || hold))
  else $error("window stall does not end with the release");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      win_collar.open |-> win_stall_q && win_req && func_stall)
  else $error("window bus open outside the window's stall");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      win_collar.open |->
      mem_ce == (win_collar.ce && (win_collar.we || !TWO_PORT)) && !test_valid_q)
  else $error("macro pins not from the window bus while it is open");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      win_collar.open && win_collar.ce |-> mem_we == win_collar.we &&
      mem_addr == (win_collar.addr & ADDR_MASK) && mem_mask == WIDTH_MASK &&
      (!win_collar.we || mem_wdata == (win_collar.wdata & WIDTH_MASK)))
  else $error("window operation altered on the macro pins");

  assert property (@(posedge clk) disable iff (!rst_n || !win_rst_n)
      !(test_mode_q && (win_stall_q || win_collar.open)))
  else $error("macro in test mode and in an online window at once");

  // the window bus moves only with the rising edge of clk, whatever the resets do; the
  // two-state simulator settles every start value at time 0, which is left out
  always @(win_collar) begin
    assert ($time == 0 || win_rst_n !== 1'b1 || clk !== 1'b0)
    else $error("window bus changed while clk is low");
  end

  // read port of a two-port macro
  if (TWO_PORT) begin : g_two_port
    assert property (@(posedge clk) disable iff (!rst_n)
        func_stall && !win_collar.open |-> mem_re == (test_read_valid_q && run_en))
    else $error("functional read enable reaches the read port in test mode");

    assert property (@(posedge clk) disable iff (!rst_n)
        func_stall && !win_collar.open && mem_re |-> mem_raddr == test_raddr_q)
    else $error("functional read address reaches the read port in test mode");

    assert property (@(negedge clk) disable iff (!rst_n && !win_rst_n)
        !func_stall |-> mem_re === func_re && mem_raddr === (func_raddr & ADDR_MASK))
    else $error("functional read port does not pass to the macro");

    assert property (@(posedge clk) disable iff (!win_rst_n)
        win_collar.open |-> mem_re == (win_collar.ce && !win_collar.we) &&
        (!mem_re || mem_raddr == (win_collar.addr & ADDR_MASK)))
    else $error("window read not on the read port");

    assert property (@(posedge clk) disable iff (!win_rst_n)
        win_collar.open |-> !(mem_ce && mem_re))
    else $error("window uses both ports in one cycle");

    // the test never reads the address it writes in the same cycle
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_collar_re |-> (lane_collar_raddr & ADDR_MASK) != (lane_collar_addr & ADDR_MASK))
    else $error("concurrent read issued at the write's address");

    assert property (@(posedge clk) disable iff (!rst_n)
        func_stall && !win_collar.open && mem_ce && mem_we && mem_re |-> mem_raddr != mem_addr)
    else $error("test read and test write at one address in one cycle");

    // at most one read per run cycle, an operation read or a concurrent read
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_collar_re |-> lane_collar_ce && lane_collar_we)
    else $error("concurrent read without a write");

    assert property (@(posedge clk) disable iff (!rst_n)
        (lane_collar_re || (lane_collar_ce && !lane_collar_we)) && !flush |=>
        test_read_valid_q && func_stall)
    else $error("issued read not taken by the test read port");

    assert property (@(posedge clk) disable iff (!rst_n)
        func_stall && !win_collar.open && mem_re |-> run_en && test_mode_q)
    else $error("test read outside a run cycle");
  end else begin : g_one_port
    assert property (@(posedge clk) disable iff (!rst_n) !lane_collar_re)
    else $error("concurrent read on a single-port macro");

    assert property (@(posedge clk) mem_re == 1'b0 && mem_raddr == '0)
    else $error("read port driven on a single-port macro");
  end

  // The read return takes exactly the test reads at the read port, the only port of a
  // single-port macro. A read RL cycles after a window open in test mode is left out, because
  // the online engine never opens one there.
  logic port_read;
  logic [TEST_LAT-1:0] port_read_q;
  logic [TEST_LAT-1:0] win_open_q;

  assign port_read = test_mode_q && !win_collar.open && (TWO_PORT ? mem_re : mem_ce && !mem_we);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_read_q <= '0;
      win_open_q  <= '0;
    end else begin
      port_read_q <= flush ? '0 : TEST_LAT'({port_read_q, port_read});
      win_open_q  <= TEST_LAT'({win_open_q, win_collar.open});
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !win_open_q[TEST_LAT-1] |-> return_valid == port_read_q[TEST_LAT-1])
  else $error("read return differs from the test reads at the read port");

  // read return buffer
  assert property (@(posedge clk) disable iff (!rst_n)
      return_pop |-> return_count != '0 || return_valid)
  else $error("read data taken before it returned");

  assert property (@(posedge clk) disable iff (!rst_n)
      return_push |-> return_count < 4'(RETURN_DEPTH) || (return_pop && !return_bypass))
  else $error("read return buffer overflow");

  assert property (@(posedge clk) disable iff (!rst_n) return_count <= 4'(RETURN_DEPTH))
  else $error("read return buffer holds more words than its depth");

  // owner's reads of an ECC entry
  if (ECC) begin : g_code
    localparam int unsigned CHECK_BITS = ecc_check_bits(DATA_BITS);
    localparam logic [DATA_W-1:0] DATA_MASK = DATA_W'({DATA_BITS{1'b1}});
    localparam logic [SYND_W-1:0] SYND_MASK = SYND_W'({CHECK_BITS{1'b1}});

    logic func_read;
    logic func_collision;
    logic [ADDR_W-1:0] func_read_addr;
    logic [TEST_LAT-1:0] func_read_q;
    logic [TEST_LAT-1:0] func_collision_q;
    logic [TEST_LAT-1:0][ADDR_W-1:0] func_read_addr_q;
    logic [DATA_W-1:0] decode_data;
    logic [SYND_W-1:0] decode_syndrome;
    gmb_ecc_class_e decode_class;
    logic [DATA_W-1:0] decode_data_q;
    logic [SYND_W-1:0] decode_syndrome_q;
    gmb_ecc_class_e decode_class_q;
    logic any_flag;

    gmb_ecc_dec #(
        .DATA_BITS(DATA_BITS)
    ) u_dec (
        .raw(mem_rdata),
        .dec_data(decode_data),
        .dec_syndrome(decode_syndrome),
        .dec_class(decode_class)
    );

    always_ff @(posedge clk) begin
      decode_data_q <= decode_data;
      decode_syndrome_q <= decode_syndrome;
      decode_class_q <= decode_class;
    end

    assign func_read = !func_stall && (TWO_PORT ? func_re : func_ce && !func_we);
    assign func_collision = TWO_PORT && func_read && func_ce && func_we &&
        (func_raddr & ADDR_MASK) == (func_addr & ADDR_MASK);
    assign func_read_addr = (TWO_PORT ? func_raddr : func_addr) & ADDR_MASK;
    assign any_flag = func_ecc_corrected || func_ecc_uncorrectable;

    always_ff @(posedge clk or negedge func_rst_n) begin
      if (!func_rst_n) begin
        func_read_q <= '0;
        func_collision_q <= '0;
      end else begin
        func_read_q <= TEST_LAT'({func_read_q, func_read && !func_collision});
        func_collision_q <= TEST_LAT'({func_collision_q, func_collision});
      end
    end

    always_ff @(posedge clk) begin
      func_read_addr_q[0] <= func_read_addr;
      for (int unsigned stage = 1; stage < TEST_LAT; stage++) begin
        func_read_addr_q[stage] <= func_read_addr_q[stage-1];
      end
    end

    // one flag per read that the code found in error, RL + 1 cycles after it
    assert property (@(posedge clk) !(func_ecc_corrected && func_ecc_uncorrectable))
    else $error("both ecc flags raised");

    assert property (@(posedge clk) !func_rst_n |-> !any_flag)
    else $error("ecc flag raised in functional reset");

    assert property (@(posedge clk) disable iff (!func_rst_n) any_flag |-> func_read_q[TEST_LAT-1])
    else $error("ecc flag without a functional read RL + 1 cycles earlier");

    assert property (@(posedge clk) disable iff (!func_rst_n)
        func_collision_q[TEST_LAT-1] |-> !any_flag)
    else $error("ecc flag raised for a read that met a write of its address");

    assert property (@(posedge clk) disable iff (!func_rst_n)
        func_read_q[TEST_LAT-1] |->
        func_ecc_corrected == (decode_class_q == CLASS_CORRECTED) &&
        func_ecc_uncorrectable == (decode_class_q == CLASS_UNCORRECTABLE))
    else $error("ecc flags differ from the class of the read");

    assert property (@(posedge clk) disable iff (!func_rst_n)
        func_read_q[TEST_LAT-1] |-> func_rdata == decode_data_q)
    else $error("functional read data is not the corrected word");

    // every flag is reported once, with the read's address and syndrome
    assert property (@(posedge clk)
        ecc_event.valid == any_flag && ecc_event.uncorrectable == func_ecc_uncorrectable)
    else $error("ecc event differs from the flags");

    assert property (@(posedge clk) !ecc_event.valid |-> ecc_event == '0)
    else $error("ecc event fields set without an event");

    assert property (@(posedge clk) disable iff (!func_rst_n)
        ecc_event.valid |-> ecc_event.addr == func_read_addr_q[TEST_LAT-1] &&
        ecc_event.syndrome == decode_syndrome_q)
    else $error("ecc event does not carry the read's address and syndrome");

    // Code words of the collar's encoder, decoded here at the falling edge, when the owner's
    // pins have settled. A word with no inject bit decodes as class none with its data, one
    // inject bit is corrected at that bit, and two are uncorrectable.
    localparam logic [DATA_W-1:0] RAW_MASK = DATA_W'({(DATA_BITS + CHECK_BITS) {1'b1}});

    logic func_write;
    logic test_write;
    logic [DATA_W-1:0] write_data;
    logic [DATA_W-1:0] write_inject;
    logic write_known;
    logic [DATA_W-1:0] write_decode_data;
    logic [SYND_W-1:0] write_decode_syndrome;
    gmb_ecc_class_e write_decode_class;

    assign func_write   = !func_stall && func_ce && func_we;
    assign test_write   = func_stall && !win_collar.open && mem_ce && mem_we && ecc_mode != ECC_RAW;
    assign write_data   = (func_write ? func_wdata : test_wdata_q) & DATA_MASK;
    assign write_inject = func_write ? '0 : test_inject_q & RAW_MASK;
    assign write_known  = !$isunknown({write_data, write_inject, mem_wdata & RAW_MASK});

    gmb_ecc_dec #(
        .DATA_BITS(DATA_BITS)
    ) u_write_dec (
        .raw(mem_wdata),
        .dec_data(write_decode_data),
        .dec_syndrome(write_decode_syndrome),
        .dec_class(write_decode_class)
    );

    code_write_clean :
    assert property (@(negedge clk)
        (func_write || test_write) && write_known && write_inject == '0 |->
        write_decode_class == CLASS_NONE && write_decode_syndrome == '0 &&
        write_decode_data == write_data)
    else $error("encoded word %h does not decode as class none", mem_wdata);

    code_write_single :
    assert property (@(negedge clk) test_write && write_known && $onehot(
        write_inject
    ) |-> write_decode_class == CLASS_CORRECTED && write_decode_syndrome == syndrome_of(
        write_inject
    ) && write_decode_data == write_data)
    else $error("encoded word with inject mask %h is not corrected at its bit", write_inject);

    code_write_double :
    assert property (@(negedge clk) test_write && write_known && $countones(
        write_inject
    ) == 2 |-> write_decode_class == CLASS_UNCORRECTABLE &&
        write_decode_data == (mem_wdata & DATA_MASK))
    else $error("encoded word with inject mask %h is not uncorrectable", write_inject);

    // Owner's reads against a reference of the code: the syndrome from the columns and the
    // raw bit whose column it equals. A word one bit from a code word is corrected at that
    // bit, and a nonzero syndrome that is no column, as every two-bit difference gives, is
    // uncorrectable.
    logic [SYND_W-1:0] read_syndrome;
    logic [DATA_W-1:0] read_flip;
    logic [DATA_W-1:0] read_raw_q;
    logic [SYND_W-1:0] read_syndrome_q;
    logic [DATA_W-1:0] read_flip_q;
    logic read_known_q;

    always_comb begin
      read_syndrome = syndrome_of(mem_rdata);
      read_flip = '0;
      for (int unsigned bit_index = 0; bit_index < DATA_BITS + CHECK_BITS; bit_index++) begin
        if (read_syndrome != '0 && read_syndrome == RAW_COLUMNS[bit_index]) begin
          read_flip[bit_index] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      read_raw_q <= mem_rdata & RAW_MASK;
      read_syndrome_q <= read_syndrome;
      read_flip_q <= read_flip;
      read_known_q <= !$isunknown(mem_rdata & RAW_MASK);
    end

    code_read_clean :
    assert property (@(posedge clk) disable iff (!func_rst_n)
        func_read_q[TEST_LAT-1] && read_known_q && read_syndrome_q == '0 |->
        !any_flag && func_rdata == (read_raw_q & DATA_MASK))
    else $error("code word %h read back with a flag or changed data", read_raw_q);

    code_read_single :
    assert property (@(posedge clk) disable iff (!func_rst_n)
        func_read_q[TEST_LAT-1] && read_known_q && read_flip_q != '0 |->
        $onehot(
        read_flip_q
    ) && func_ecc_corrected && !func_ecc_uncorrectable && func_rdata ==
        ((read_raw_q ^ read_flip_q) & DATA_MASK) && ecc_event.syndrome == read_syndrome_q)
    else
      $error("read %h one bit from a code word not corrected at bit %h", read_raw_q, read_flip_q);

    code_read_double :
    assert property (@(posedge clk) disable iff (!func_rst_n)
        func_read_q[TEST_LAT-1] && read_known_q && read_syndrome_q != '0 && read_flip_q == '0 |->
        func_ecc_uncorrectable && !func_ecc_corrected &&
        func_rdata == (read_raw_q & DATA_MASK) && ecc_event.syndrome == read_syndrome_q)
    else $error("read %h with syndrome %h not uncorrectable", read_raw_q, read_syndrome_q);

    // test returns: raw words in raw mode, corrected data bits otherwise
    assert property (@(posedge clk) disable iff (!rst_n)
        return_pop && ecc_mode == ECC_RAW |->
        lane_syndrome == '0 && lane_class == CLASS_NONE && (lane_rdata & ~WIDTH_MASK) == '0)
    else $error("raw mode read returned with a syndrome or class");

    assert property (@(posedge clk) disable iff (!rst_n)
        return_pop && ecc_mode != ECC_RAW |->
        (lane_rdata & ~DATA_MASK) == '0 && (lane_syndrome & ~SYND_MASK) == '0 &&
        (lane_syndrome == '0) == (lane_class == CLASS_NONE) &&
        lane_class != gmb_ecc_class_e'(2'd3))
    else $error("coded read returned bits outside its data or an invalid class");
  end else begin : g_no_code
    assert property (@(posedge clk)
        !func_ecc_corrected && !func_ecc_uncorrectable && ecc_event == '0 &&
        lane_syndrome == '0 && lane_class == CLASS_NONE && test_inject_q == '0)
    else $error("ecc output of an entry without ecc");
  end

endmodule
