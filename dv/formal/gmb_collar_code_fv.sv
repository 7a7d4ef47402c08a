module gmb_collar_code_fv
  import gmb_pkg::*;
#(
    parameter bit TWO_PORT = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic win_rst_n,
    input logic func_rst_n,
    input gmb_ecc_mode_e ecc_mode,
    input logic hold,
    input logic win_req,
    input logic win_gnt,
    input gmb_win_down_t win_collar,
    input logic run_en,
    input logic run_clear,
    input logic abort,
    input logic finish,
    input logic lane_ce,
    input logic lane_we,
    input logic [ADDR_W-1:0] lane_addr,
    input logic [DATA_W-1:0] lane_wdata,
    input logic [DATA_W-1:0] lane_inject,
    input logic lane_re,
    input logic [ADDR_W-1:0] lane_raddr,
    input logic lane_pop,
    input logic [DATA_W-1:0] mem_rdata,
    input gmb_mem_req_t func,
    input logic func_re,
    input logic [ADDR_W-1:0] func_raddr
);

  // 12 words of 8 data bits in 13 raw bits, mux 2, read latency 2, safety collar
  function automatic gmb_macro_cfg_t make_cfg();
    gmb_macro_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(12);
    cfg.width = WIDTH_W'(13);
    cfg.data_width = WIDTH_W'(8);
    cfg.col_mux_log2 = COL_MUX_LOG2_W'(1);
    cfg.read_latency = RL_W'(2);
    cfg.ports = PORTS_W'(TWO_PORT ? 2 : 1);
    return cfg;
  endfunction

  localparam gmb_macro_cfg_t CFG = make_cfg();
  localparam int unsigned TEST_LAT = 3;
  localparam logic [ADDR_W-1:0] ADDR_MASK = ADDR_W'(4'hF);

  gmb_mem_req_t mem;
  logic mem_re;
  logic [ADDR_W-1:0] mem_raddr;
  gmb_win_up_t collar_win;
  logic [DATA_W-1:0] lane_rdata;
  logic [SYND_W-1:0] lane_syndrome;
  gmb_ecc_class_e lane_class;
  logic [DATA_W-1:0] func_rdata;
  logic corrected;
  logic uncorrectable;
  gmb_ecc_event_t ecc_event;
  logic stall;
  logic test_mode;

  gmb_collar #(
      .CFG(CFG),
      .SAFETY(1'b1)
  ) u_collar (
      .clk(clk),
      .rst_n(rst_n),
      .win_rst_n(win_rst_n),
      .func_rst_n(func_rst_n),
      .wrap_collar_hold(hold),
      .win_req(win_req),
      .win_gnt(win_gnt),
      .win_collar(win_collar),
      .collar_win(collar_win),
      .wrap_collar_run_en(run_en),
      .wrap_collar_run_clear(run_clear),
      .wrap_collar_abort(abort),
      .wrap_collar_finish(finish),
      .collar_wrap_test_mode(test_mode),
      .wrap_collar_ecc_mode(ecc_mode),
      .collar_wrap_ecc_event(ecc_event),
      .lane_collar_ce(lane_ce),
      .lane_collar_we(lane_we),
      .lane_collar_addr(lane_addr),
      .lane_collar_wdata(lane_wdata),
      .lane_collar_inject(lane_inject),
      .lane_collar_re(lane_re),
      .lane_collar_raddr(lane_raddr),
      .lane_collar_pop(lane_pop),
      .collar_lane_rdata(lane_rdata),
      .collar_lane_syndrome(lane_syndrome),
      .collar_lane_class(lane_class),
      .func_ce(func.ce),
      .func_we(func.we),
      .func_addr(func.addr),
      .func_wdata(func.wdata),
      .func_mask(func.mask),
      .func_re(func_re),
      .func_raddr(func_raddr),
      .func_rdata(func_rdata),
      .func_ecc_corrected(corrected),
      .func_ecc_uncorrectable(uncorrectable),
      .func_stall(stall),
      .mem_ce(mem.ce),
      .mem_we(mem.we),
      .mem_addr(mem.addr),
      .mem_wdata(mem.wdata),
      .mem_mask(mem.mask),
      .mem_re(mem_re),
      .mem_raddr(mem_raddr),
      .mem_rdata(mem_rdata)
  );

  // every reset asserted in the first cycle and free after it; the environment is free
  logic init;

  gmb_reset_fv #(
      .RESETS(3),
      .FREE  (1'b1)
  ) u_reset (
      .clk  (clk),
      .rst_n({rst_n, win_rst_n, func_rst_n}),
      .init (init)
  );

  // owner's reads that met no write of their address, RL + 1 cycles back
  logic func_read;
  logic [TEST_LAT-1:0] func_read_q;

  assign func_read = !stall && (TWO_PORT ? func_re && !(func.ce && func.we &&
      (func.addr & ADDR_MASK) == (func_raddr & ADDR_MASK)) : func.ce && !func.we);

  always_ff @(posedge clk or negedge func_rst_n) begin
    if (!func_rst_n) begin
      func_read_q <= '0;
    end else begin
      func_read_q <= TEST_LAT'({func_read_q, func_read});
    end
  end

  // The code on the collar's own words, with the columns of the worked example. A word that
  // the collar writes decodes as class none with its data, or with one or two inject bits as
  // corrected at that bit or uncorrectable. An owner's read one bit from a code word is
  // corrected at that bit, and one whose nonzero syndrome is no column, as every two-bit
  // difference gives, is uncorrectable.
  localparam logic [12:0][4:0] COLUMN = {
    5'b10000,
    5'b01000,
    5'b00100,
    5'b00010,
    5'b00001,
    5'b11001,
    5'b10110,
    5'b10101,
    5'b10011,
    5'b01110,
    5'b01101,
    5'b01011,
    5'b00111
  };

  function automatic logic [4:0] syndrome_of(logic [12:0] raw);
    logic [4:0] syndrome = '0;
    for (int unsigned bit_index = 0; bit_index < 13; bit_index++) begin
      if (raw[bit_index]) syndrome = syndrome ^ COLUMN[bit_index];
    end
    return syndrome;
  endfunction

  function automatic logic [12:0] flip_of(logic [4:0] syndrome);
    logic [12:0] flip = '0;
    for (int unsigned bit_index = 0; bit_index < 13; bit_index++) begin
      flip[bit_index] = syndrome != '0 && syndrome == COLUMN[bit_index];
    end
    return flip;
  endfunction

  logic test_write;
  logic [12:0] inject;
  logic [12:0] write_word;
  logic [4:0] write_syndrome;
  logic [12:0] read_raw_q;
  logic [4:0] read_syndrome;
  logic [12:0] read_flip;

  assign test_write = stall && !win_collar.open && mem.ce && mem.we && ecc_mode != ECC_RAW;
  assign inject = u_collar.test_inject_q[12:0];
  assign write_word = mem.wdata[12:0];
  assign write_syndrome = syndrome_of(write_word);

  logic read_bypass_q;

  always_ff @(posedge clk) begin
    read_raw_q <= mem_rdata[12:0];
    read_bypass_q <= u_collar.g_code.return_raw;
  end

  assign read_syndrome = syndrome_of(read_raw_q);
  assign read_flip = flip_of(read_syndrome);

  always_comb begin
    if (!init) begin
      if (!stall && !win_collar.open && mem.ce && mem.we) begin
        assert (write_syndrome == '0 && write_word[7:0] == func.wdata[7:0]);
      end
      if (test_write) assert (write_word[7:0] == (u_collar.test_wdata_q[7:0] ^ inject[7:0]));
      if (test_write && inject == '0) assert (write_syndrome == '0);
      if (test_write && $countones(inject) == 1) assert (write_syndrome == syndrome_of(inject));
      if (test_write && $countones(inject) == 2) begin
        assert (write_syndrome != '0 && flip_of(write_syndrome) == '0);
      end

      // Induction helpers. An owner's read and a test read never share an edge, so the raw
      // mode bypass of the decode register never meets an owner's read, and the decode
      // register holds the decode of the word read.
      assert (u_collar.g_code.func_read_q == func_read_q);
      assert ((u_collar.read_pend_q & func_read_q) == '0);
      if (!read_bypass_q) begin
        assert (u_collar.g_code.decode_syndrome_q == read_syndrome);
        assert (u_collar.g_code.decode_data_q[7:0] == (read_raw_q[7:0] ^ read_flip[7:0]));
        assert (u_collar.g_code.syndrome_class == (read_syndrome == '0 ? CLASS_NONE :
            read_flip != '0 ? CLASS_CORRECTED : CLASS_UNCORRECTABLE));
      end

      if (func_rst_n && func_read_q[TEST_LAT-1]) begin
        if (read_syndrome == '0) begin
          assert (!corrected && !uncorrectable);
          assert (func_rdata == DATA_W'(read_raw_q[7:0]));
        end
        if (read_flip != '0) begin
          assert (corrected && ecc_event.syndrome == SYND_W'(read_syndrome));
          assert (func_rdata == DATA_W'(read_raw_q[7:0] ^ read_flip[7:0]));
        end
        if (read_syndrome != '0 && read_flip == '0) begin
          assert (uncorrectable && ecc_event.syndrome == SYND_W'(read_syndrome));
          assert (func_rdata == DATA_W'(read_raw_q[7:0]));
        end
      end
    end
  end

  // reachable cases
  always_comb begin
    if (!init) begin
      cover (corrected && read_flip[12:8] != '0);
      cover (corrected && read_flip[7:0] != '0 && test_mode);
      cover (uncorrectable && func_rdata != '0);
      cover (test_write && $countones(inject) == 2);
      cover (test_write && $countones(inject) == 1 && inject[12]);
    end
  end

endmodule
