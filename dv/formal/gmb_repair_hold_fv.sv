module gmb_repair_hold_fv
  import gmb_pkg::*;
#(
    parameter int unsigned ROWS = 1,
    parameter int unsigned COLS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic func_rst_n,
    input logic win_rst_n,
    input logic hold,
    input logic shift,
    input logic si,
    input logic capture,
    input logic update,
    input logic update_all,
    input gmb_bira_t bira_result
);

  // 16 rows x mux 2, 8 bits wide
  function automatic gmb_macro_cfg_t make_cfg();
    gmb_macro_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(32);
    cfg.width = WIDTH_W'(8);
    cfg.col_mux_log2 = COL_MUX_LOG2_W'(1);
    cfg.read_latency = RL_W'(1);
    cfg.spare_rows = SPARE_CNT_W'(ROWS);
    cfg.spare_cols = SPARE_CNT_W'(COLS);
    return cfg;
  endfunction

  localparam gmb_macro_cfg_t CFG = make_cfg();

  logic so;
  logic loaded;
  gmb_repair_t in_use;
  gmb_repair_t repair;

  gmb_repair_seg #(
      .CFG(CFG)
  ) u_seg (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .win_rst_n(win_rst_n),
      .wrap_seg_hold(hold),
      .wrap_seg_shift(shift),
      .wrap_seg_si(si),
      .wrap_seg_capture(capture),
      .wrap_seg_update(update),
      .wrap_seg_update_all(update_all),
      .bira_seg_result(bira_result),
      .seg_wrap_so(so),
      .seg_wrap_loaded(loaded),
      .seg_bira_in_use(in_use),
      .seg_mem_repair(repair)
  );

  logic init;

  gmb_reset_fv #(
      .RESETS(3),
      .FREE  (1'b1)
  ) u_reset (
      .clk  (clk),
      .rst_n({rst_n, func_rst_n, win_rst_n}),
      .init (init)
  );

  // the cycle before
  gmb_repair_t repair_q;
  logic hold_q;
  logic win_rst_n_q;

  always_ff @(posedge clk) begin
    repair_q <= repair;
    hold_q <= hold;
    win_rst_n_q <= win_rst_n;
  end

  // properties
  always_comb begin
    if (!init) begin
      // from the rise of the hold until it falls the outputs keep the value of the cycle
      // before the rise, whatever func_rst_n and the chain do
      if (win_rst_n_q && win_rst_n && hold) assert (repair == repair_q);
      // without the hold the outputs are the update stage, which the analysis reads too
      if (!hold) assert (repair == u_seg.repair_q);
      assert (in_use == u_seg.repair_q);
    end
  end

  // reachable states
  always_comb begin
    if (!init) begin
      cover (hold_q && hold && !func_rst_n && repair != '0);
      cover (hold_q && hold && update_all && func_rst_n && u_seg.repair_q != repair);
      cover (hold_q && !hold && win_rst_n && func_rst_n && repair != repair_q);
    end
  end

endmodule
