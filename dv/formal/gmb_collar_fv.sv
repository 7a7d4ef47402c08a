module gmb_collar_fv
  import gmb_pkg::*;
#(
    parameter bit SAFETY   = 1'b1,
    parameter bit TWO_PORT = 1'b0,
    parameter bit ECC      = 1'b0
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
    // two owners that differ in everything they drive
    input gmb_mem_req_t func_a,
    input gmb_mem_req_t func_b,
    input logic func_re_a,
    input logic func_re_b,
    input logic [ADDR_W-1:0] func_raddr_a,
    input logic [ADDR_W-1:0] func_raddr_b
);

  // 12 words x 8 bits, mux 2, read latency 2, one or two ports, or 8 data bits in 13 raw bits
  // of an ECC entry
  function automatic gmb_macro_cfg_t make_cfg();
    gmb_macro_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(12);
    cfg.width = WIDTH_W'(ECC ? 13 : 8);
    cfg.data_width = WIDTH_W'(ECC ? 8 : 0);
    cfg.col_mux_log2 = COL_MUX_LOG2_W'(1);
    cfg.read_latency = RL_W'(2);
    cfg.ports = PORTS_W'(TWO_PORT ? 2 : 1);
    return cfg;
  endfunction

  localparam gmb_macro_cfg_t CFG = make_cfg();
  localparam logic [DATA_W-1:0] WIDTH_MASK = ECC ? DATA_W'(13'h1FFF) : DATA_W'(8'hFF);
  localparam int unsigned TEST_LAT = ECC ? 3 : 2;

  // check bits of 8 data bits as the specification's worked example lists them
  function automatic logic [DATA_W-1:0] encode(logic [DATA_W-1:0] data);
    logic [4:0] check;
    check[0] = ^{data[0], data[1], data[2], data[4], data[5], data[7]};
    check[1] = ^{data[0], data[1], data[3], data[4], data[6]};
    check[2] = ^{data[0], data[2], data[3], data[5], data[6]};
    check[3] = ^{data[1], data[2], data[3], data[7]};
    check[4] = ^{data[4], data[5], data[6], data[7]};
    return DATA_W'({check, data[7:0]});
  endfunction
  localparam logic [ADDR_W-1:0] ADDR_MASK = ADDR_W'(4'hF);

  gmb_mem_req_t mem_a;
  gmb_mem_req_t mem_b;
  logic [DATA_W-1:0] func_rdata_a;
  logic [DATA_W-1:0] func_rdata_b;
  logic stall_a;
  logic stall_b;
  logic test_mode_a;
  logic test_mode_b;
  logic mem_re_a;
  logic mem_re_b;
  logic [ADDR_W-1:0] mem_raddr_a;
  logic [ADDR_W-1:0] mem_raddr_b;
  logic [DATA_W-1:0] lane_rdata_a;
  logic [DATA_W-1:0] lane_rdata_b;
  logic [SYND_W-1:0] lane_syndrome_a;
  logic [SYND_W-1:0] lane_syndrome_b;
  gmb_ecc_class_e lane_class_a;
  gmb_ecc_class_e lane_class_b;
  logic corrected_a;
  logic uncorrectable_a;
  gmb_ecc_event_t event_a;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    gmb_mem_req_t func;
    gmb_mem_req_t mem;
    logic func_re;
    logic [ADDR_W-1:0] func_raddr;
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
    logic win_stall;
    logic test_mode;

    assign func = copy == 0 ? func_a : func_b;
    assign func_re = copy == 0 ? func_re_a : func_re_b;
    assign func_raddr = copy == 0 ? func_raddr_a : func_raddr_b;

    gmb_collar #(
        .CFG(CFG),
        .SAFETY(SAFETY)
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
        .collar_wrap_win_stall(win_stall),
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
  end

  assign mem_a = g_copy[0].mem;
  assign mem_b = g_copy[1].mem;
  assign func_rdata_a = g_copy[0].func_rdata;
  assign func_rdata_b = g_copy[1].func_rdata;
  assign stall_a = g_copy[0].stall;
  assign stall_b = g_copy[1].stall;
  assign test_mode_a = g_copy[0].test_mode;
  assign test_mode_b = g_copy[1].test_mode;
  assign mem_re_a = g_copy[0].mem_re;
  assign mem_re_b = g_copy[1].mem_re;
  assign mem_raddr_a = g_copy[0].mem_raddr;
  assign mem_raddr_b = g_copy[1].mem_raddr;
  assign lane_rdata_a = g_copy[0].lane_rdata;
  assign lane_rdata_b = g_copy[1].lane_rdata;
  assign lane_syndrome_a = g_copy[0].lane_syndrome;
  assign lane_syndrome_b = g_copy[1].lane_syndrome;
  assign lane_class_a = g_copy[0].lane_class;
  assign lane_class_b = g_copy[1].lane_class;
  assign corrected_a = g_copy[0].corrected;
  assign uncorrectable_a = g_copy[0].uncorrectable;
  assign event_a = g_copy[0].ecc_event;

  logic init;

  gmb_reset_fv #(
      .RESETS(3),
      .FREE  (1'b1)
  ) u_reset (
      .clk  (clk),
      .rst_n({rst_n, win_rst_n, func_rst_n}),
      .init (init)
  );

  // both copies start alike; the test port's data flops, the return buffer and the decode
  // register have no reset
  always_comb begin
    if (init) begin
      assume (g_copy[0].u_collar.test_we_q == g_copy[1].u_collar.test_we_q);
      assume (g_copy[0].u_collar.test_addr_q == g_copy[1].u_collar.test_addr_q);
      assume (g_copy[0].u_collar.test_wdata_q == g_copy[1].u_collar.test_wdata_q);
      assume (g_copy[0].u_collar.test_inject_q == g_copy[1].u_collar.test_inject_q);
      assume (g_copy[0].u_collar.test_raddr_q == g_copy[1].u_collar.test_raddr_q);
      assume (g_copy[0].u_collar.return_q == g_copy[1].u_collar.return_q);
    end
  end

  if (ECC) begin : g_decode_init
    always_comb begin
      if (init) begin
        assume (g_copy[0].u_collar.g_code.decode_data_q == g_copy[1].u_collar.g_code.decode_data_q);
        assume (g_copy[0].u_collar.g_code.decode_syndrome_q ==
                g_copy[1].u_collar.g_code.decode_syndrome_q);
      end
    end
  end

  // A grant counts a cycle after the owner drives it, while the request is up then. The
  // window holds the macro from the cycle after that until the request falls.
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

  // the engine opens the window bus only inside the window's stall
  always_comb begin
    if (win_collar.open) assume (SAFETY && win_held_q && win_req);
  end

  // a concurrent read comes only with a write, on a two-port macro; on a single-port macro
  // the lane's read port inputs stay free, because the collar must ignore them
  always_comb begin
    if (TWO_PORT && lane_re) assume (lane_ce && lane_we);
  end

  // test reads at the macro's read port, the only port of a single-port macro
  logic port_read;
  logic port_read_q;
  logic win_open_q;

  assign port_read = test_mode_a && !win_collar.open &&
      (TWO_PORT ? mem_re_a : (mem_a.ce && !mem_a.we));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_read_q <= 1'b0;
      win_open_q  <= 1'b0;
    end else begin
      port_read_q <= port_read && !run_clear && !abort;
      win_open_q  <= win_collar.open;
    end
  end

  // properties
  always_comb begin
    if (!init) begin
      // the stall and test mode do not depend on the owner
      assert (stall_a == stall_b && test_mode_a == test_mode_b);
      // the owner is stalled in test mode and while a window holds the macro
      if (test_mode_a) assert (stall_a);
      if (SAFETY && win_held_q && win_req) assert (stall_a);
      // the repair segment's hold is the window's own part of the stall
      assert (g_copy[0].win_stall == (SAFETY && win_held_q && win_req));
      // while stalled, no functional input reaches either port
      if (stall_a) assert (mem_a == mem_b);
      if (stall_a) assert (mem_re_a == mem_re_b && mem_raddr_a == mem_raddr_b);
      // otherwise the functional pins pass, on the macro's own bits
      if (!stall_a) begin
        assert (mem_a.ce == func_a.ce && mem_a.we == func_a.we);
        assert (mem_a.addr == (func_a.addr & ADDR_MASK));
        if (!ECC) assert (mem_a.wdata == (func_a.wdata & WIDTH_MASK));
        if (!ECC) assert (mem_a.mask == (func_a.mask & WIDTH_MASK));
        // an ECC entry writes the owner's data encoded, as a whole word
        if (ECC) assert (mem_a.wdata == encode(func_a.wdata) && mem_a.mask == WIDTH_MASK);
      end
      if (!stall_a && TWO_PORT) begin
        assert (mem_re_a == func_re_a);
        assert (mem_raddr_a == (func_raddr_a & ADDR_MASK));
      end
      // a single-port macro keeps its read port at 0
      if (!TWO_PORT) assert (mem_re_a == 1'b0 && mem_raddr_a == '0);
      // The read return counts exactly the test reads at the read port. A window open in
      // test mode is left out, because the engine never opens one there.
      if (!win_open_q) assert (g_copy[0].u_collar.read_pend_q[0] == port_read_q);
      // read data always follows the macro, through the decode register of an ECC entry
      if (!ECC) assert (func_rdata_a == (mem_rdata & WIDTH_MASK));
      assert (func_rdata_b == func_rdata_a);
      // the test's read return does not depend on the owner
      assert (lane_rdata_a == lane_rdata_b);
      assert (lane_syndrome_a == lane_syndrome_b && lane_class_a == lane_class_b);
    end
  end

  // test writes of an ECC entry: raw in raw mode, else encoded with the inject mask inverted
  if (ECC) begin : g_test_word
    always_comb begin
      if (!init && stall_a && !win_collar.open && mem_a.ce && mem_a.we) begin
        if (ecc_mode == ECC_RAW) assert (mem_a.wdata == g_copy[0].u_collar.test_wdata_q);
        if (ecc_mode != ECC_RAW)
          assert (mem_a.wdata == (encode(
              g_copy[0].u_collar.test_wdata_q
          ) ^ g_copy[0].u_collar.test_inject_q));
      end
    end
  end

  // ECC flags: one at most, with the event, and only RL + 1 cycles after an owner's read that
  // met no write of its address, under func_rst_n
  logic func_read;
  logic [TEST_LAT-1:0] func_read_q;

  assign func_read = !stall_a && (TWO_PORT ? func_re_a && !(func_a.ce && func_a.we &&
      (func_a.addr & ADDR_MASK) == (func_raddr_a & ADDR_MASK)) : func_a.ce && !func_a.we);

  always_ff @(posedge clk or negedge func_rst_n) begin
    if (!func_rst_n) begin
      func_read_q <= '0;
    end else begin
      func_read_q <= TEST_LAT'({func_read_q, func_read});
    end
  end

  always_comb begin
    if (!init) begin
      assert (!(corrected_a && uncorrectable_a));
      assert (event_a.valid == (corrected_a || uncorrectable_a));
      assert (event_a.uncorrectable == uncorrectable_a);
      if (!event_a.valid) assert (event_a == '0);
      if (!func_rst_n) assert (!corrected_a && !uncorrectable_a);
      if (!ECC) assert (!corrected_a && !uncorrectable_a);
      if (!ECC) assert (lane_syndrome_a == '0 && lane_class_a == CLASS_NONE);
      if (ECC && (corrected_a || uncorrectable_a)) assert (func_read_q[TEST_LAT-1]);
    end
  end

  // reachable states
  always_comb begin
    if (!init) begin
      cover (test_mode_a && mem_a.ce && func_a.ce && func_a.addr != func_b.addr);
      cover (test_mode_a && !mem_a.ce && func_a.ce && func_a.we && !hold);
      cover (!stall_a && func_a.ce && func_a.we && rst_n);
      cover (stall_a && !test_mode_a && hold && func_a.ce);
    end
  end

  if (ECC) begin : g_code_cover
    always_comb begin
      if (!init) begin
        cover (test_mode_a && mem_a.ce && mem_a.we && ecc_mode == ECC_INJECT2 && func_a.ce);
        cover (corrected_a && test_mode_a);
        cover (uncorrectable_a && !rst_n);
        cover (lane_class_a == CLASS_UNCORRECTABLE && g_copy[0].u_collar.return_pop);
      end
    end
  end

  if (TWO_PORT) begin : g_read_port_cover
    always_comb begin
      if (!init) begin
        cover (test_mode_a && mem_a.ce && mem_a.we && mem_re_a && func_re_a &&
               func_raddr_a != func_raddr_b);
        cover (test_mode_a && mem_re_a && !mem_a.ce && func_a.ce);
        cover (!stall_a && func_re_a && func_a.ce && func_a.we);
      end
    end
  end

  if (SAFETY) begin : g_window_cover
    always_comb begin
      if (!init) begin
        cover (win_held_q && win_req && win_collar.open && mem_a.ce && func_a.ce);
        cover (win_held_q && win_req && !win_collar.open && func_a.ce && !test_mode_a);
        cover (win_held_q && win_req && !rst_n && func_a.ce);
        if (TWO_PORT) cover (win_collar.open && mem_re_a && func_re_a);
      end
    end
  end

endmodule
