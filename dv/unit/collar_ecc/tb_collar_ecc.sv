module tb_collar_ecc
  import gmb_pkg::*;
#(
    parameter int unsigned DATA_BITS = 8,
    parameter int unsigned READ_LATENCY = 2,
    parameter int unsigned PORTS = 1,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic func_rst_n,

    input logic run_en,
    input logic run_clear,
    input logic run_abort,
    input logic finish,
    input gmb_ecc_mode_e ecc_mode,
    output logic test_mode,

    input logic lane_ce,
    input logic lane_we,
    input logic [ADDR_W-1:0] lane_addr,
    input logic [DATA_W-1:0] lane_wdata,
    input logic [DATA_W-1:0] lane_inject,
    input logic lane_re,
    input logic [ADDR_W-1:0] lane_raddr,
    input logic lane_pop,
    output logic [DATA_W-1:0] lane_rdata,
    output logic [SYND_W-1:0] lane_syndrome,
    output gmb_ecc_class_e lane_class,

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
    output gmb_ecc_event_t ecc_event,
    output logic func_stall,

    input logic win_req,
    input logic win_gnt,
    input logic win_open,
    input logic win_ce,
    input logic win_we,
    input logic [ADDR_W-1:0] win_addr,
    input logic [DATA_W-1:0] win_wdata,
    output logic [DATA_W-1:0] win_rdata,

    // bit flips in the macro model, a clear of every word and a look at its raw words
    input logic clear_cells,
    input logic poke_en,
    input logic [ADDR_W-1:0] poke_addr,
    input logic [DATA_W-1:0] poke_flip,
    input logic [ADDR_W-1:0] peek_addr,
    output logic [DATA_W-1:0] peek_word,
    output logic [7:0] cfg_width,
    output logic [15:0] cfg_depth
);

  localparam int unsigned WIDTH = DATA_BITS + ecc_check_bits(DATA_BITS);
  localparam int unsigned ADDR_BITS = clog2_min1(DEPTH);

  function automatic gmb_macro_cfg_t make_cfg();
    gmb_macro_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(DEPTH);
    cfg.width = WIDTH_W'(WIDTH);
    cfg.data_width = WIDTH_W'(DATA_BITS);
    cfg.col_mux_log2 = COL_MUX_LOG2_W'(1);
    cfg.read_latency = RL_W'(READ_LATENCY);
    cfg.ports = PORTS_W'(PORTS);
    cfg.weight = WEIGHT_W'(1);
    cfg.weight_concurrent = WEIGHT_W'(1);
    return cfg;
  endfunction

  localparam gmb_macro_cfg_t CFG = make_cfg();

  logic mem_ce;
  logic mem_we;
  logic [ADDR_W-1:0] mem_addr;
  logic [DATA_W-1:0] mem_wdata;
  logic [DATA_W-1:0] mem_mask;
  logic mem_re;
  logic [ADDR_W-1:0] mem_raddr;
  logic [DATA_W-1:0] mem_rdata;
  gmb_win_down_t win_collar;
  gmb_win_up_t collar_win;

  assign cfg_width = 8'(WIDTH);
  assign cfg_depth = 16'(DEPTH);

  always_comb begin
    win_collar.open = win_open;
    win_collar.ce = win_ce;
    win_collar.we = win_we;
    win_collar.addr = win_addr;
    win_collar.wdata = win_wdata;
  end

  assign win_rdata = collar_win.rdata;

  gmb_collar #(
      .CFG(CFG),
      .SAFETY(1'b1)
  ) u_collar (
      .clk(clk),
      .rst_n(rst_n),
      .win_rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .wrap_collar_hold(1'b0),
      .win_req(win_req),
      .win_gnt(win_gnt),
      .win_collar(win_collar),
      .collar_win(collar_win),
      .wrap_collar_run_en(run_en),
      .wrap_collar_run_clear(run_clear),
      .wrap_collar_abort(run_abort),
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
      .func_ce(func_ce),
      .func_we(func_we),
      .func_addr(func_addr),
      .func_wdata(func_wdata),
      .func_mask(func_mask),
      .func_re(func_re),
      .func_raddr(func_raddr),
      .func_rdata(func_rdata),
      .func_ecc_corrected(func_ecc_corrected),
      .func_ecc_uncorrectable(func_ecc_uncorrectable),
      .func_stall(func_stall),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_wdata(mem_wdata),
      .mem_mask(mem_mask),
      .mem_re(mem_re),
      .mem_raddr(mem_raddr),
      .mem_rdata(mem_rdata)
  );

  // macro model: a read returns the word from before a write in the same cycle, and
  // mem_rdata carries a moving pattern outside the cycle of a read's word
  logic [DATA_W-1:0] cells[DEPTH];
  logic [READ_LATENCY-1:0][DATA_W-1:0] read_q;
  logic [DATA_W-1:0] junk_q;
  logic read_now;
  logic [ADDR_BITS-1:0] read_addr;

  assign read_now  = (PORTS == 2) ? mem_re : mem_ce && !mem_we;
  assign read_addr = ADDR_BITS'((PORTS == 2) ? mem_raddr : mem_addr);

  always_ff @(posedge clk) begin
    junk_q <= {junk_q[DATA_W-2:0], ~^{junk_q[DATA_W-1], junk_q[DATA_W-6], junk_q[3]}};
    read_q[0] <= read_now ? cells[read_addr] : junk_q;
    for (int unsigned stage = 1; stage < READ_LATENCY; stage++) begin
      read_q[stage] <= read_q[stage-1];
    end
    if (clear_cells) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        cells[index] <= '0;
      end
    end else if (mem_ce && mem_we) begin
      cells[ADDR_BITS'(mem_addr)] <= (cells[ADDR_BITS'(mem_addr)] & ~mem_mask) |
          (mem_wdata & mem_mask);
    end
    if (poke_en) begin
      cells[ADDR_BITS'(poke_addr)] <= cells[ADDR_BITS'(poke_addr)] ^ poke_flip;
    end
  end

  assign mem_rdata = read_q[READ_LATENCY-1];
  assign peek_word = cells[ADDR_BITS'(peek_addr)];

  initial begin
    junk_q = {DATA_W / 8{8'h5A}};
    for (int unsigned index = 0; index < DEPTH; index++) begin
      cells[index] = '0;
    end
  end

endmodule
