module gmb_mem_wrap
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned MACRO_INDEX = 0,
    parameter int unsigned LINK_STAGES = 3,
    parameter bit SAFETY = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic func_rst_n,
    input logic win_rst_n,

    input  gmb_link_down_t pipe_wrap_link,
    output gmb_link_up_t   wrap_hub_link,
    input  gmb_win_down_t  hub_wrap_win,
    output gmb_win_up_t    wrap_hub_win,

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
    input logic win_req,
    input logic win_gnt,

    output logic mem_ce,
    output logic mem_we,
    output logic [ADDR_W-1:0] mem_addr,
    output logic [DATA_W-1:0] mem_wdata,
    output logic [DATA_W-1:0] mem_mask,
    output logic mem_re,
    output logic [ADDR_W-1:0] mem_raddr,
    input logic [DATA_W-1:0] mem_rdata,
    output gmb_repair_t mem_repair
);

  // the finish pulse leaves when W reaches e + T + 6 for test latency T
  localparam int unsigned FINISH_WAIT = cfg_test_latency(CFG) + 5;
  localparam int unsigned FINISH_WAIT_W = $clog2(FINISH_WAIT + 1);
  localparam int unsigned ROUND_TRIP = fail_round_trip(LINK_STAGES);
  localparam int unsigned POOL_CREDITS = fail_pool_credits(LINK_STAGES);
  localparam int unsigned CREDIT_W = $clog2(ROUND_TRIP + 1);
  localparam bit HAS_SPARES = (CFG.spare_rows != '0) || (CFG.spare_cols != '0);
  localparam bit ECC = cfg_ecc(CFG);
  localparam bit POWERUP_HOLD = SAFETY && CFG.powerup;

  // units with their own copy of the run controls
  localparam int unsigned UNIT_WRAP = 0;
  localparam int unsigned UNIT_ISSUE = 1;
  localparam int unsigned UNIT_COMPARE = 2;
  localparam int unsigned UNIT_FIFO = 3;
  localparam int unsigned UNIT_ANALYZER = 4;
  localparam int unsigned UNIT_COLLAR = 5;
  localparam int unsigned UNITS = 6;
  localparam int unsigned START_UNITS = 2;

  gmb_link_down_t hub_wrap_link;
  gmb_run_ctl_t run_next;
  logic start_next;
  (* keep *) gmb_run_ctl_t [UNITS-1:0] run_q;
  (* keep *) logic [START_UNITS-1:0] start_q;
  (* keep *) logic count_en_q;
  (* keep *) logic count_clear_q;
  logic run_en;
  logic run_clear;
  logic run_abort;
  logic lane_start;
  logic [STAMP_W-1:0] run_count_q;

  logic load_open_q;
  logic load_en;
  gmb_load_settings_t load_settings;
  gmb_load_range_t load_range;
  gmb_prog_t prog_q;
  gmb_settings_t settings_q;
  logic run_not_analysed;

  logic lane_wrap_last;
  logic lane_wrap_push;
  gmb_fail_t lane_wrap_push_entry;
  logic lane_wrap_fifo_empty;
  logic lane_wrap_fifo_low;
  gmb_fail_t lane_wrap_fail_head;
  logic lane_collar_ce;
  logic lane_collar_we;
  logic [ADDR_W-1:0] lane_collar_addr;
  logic [DATA_W-1:0] lane_collar_wdata;
  logic [DATA_W-1:0] lane_collar_inject;
  logic lane_collar_re;
  logic [ADDR_W-1:0] lane_collar_raddr;
  logic lane_collar_pop;
  logic [DATA_W-1:0] collar_lane_rdata;
  logic [SYND_W-1:0] collar_lane_syndrome;
  gmb_ecc_class_e collar_lane_class;
  logic collar_wrap_test_mode;
  gmb_ecc_event_t collar_wrap_ecc_event;
  gmb_ecc_event_t ecc_event_q;

  logic [FINISH_WAIT_W-1:0] finish_wait_q;
  logic finish_now;
  logic lane_finish_q;
  logic lane_busy_q;
  logic lane_fail_q;

  logic [CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0] credit_gain;
  logic [CREDIT_W-1:0] credit_loss;
  logic pool_held_q;
  logic pool_want_q;
  logic pool_release;
  logic pool_release_q;
  logic fail_send;
  logic fail_valid_q;
  gmb_fail_t fail_q;
  logic [STAMP_W-1:0] mark_q;
  logic mark_inf_q;

  gmb_bira_t bira_result;
  logic seg_wrap_so;
  logic seg_wrap_loaded;
  logic collar_wrap_win_stall;
  logic powerup_hold_q;
  logic wrap_collar_hold;

  logic link_unused;

  // Down stage. The whole word takes this stage, so that the run controls keep their
  // timing against the start, the program load and the credits. Each unit reads its own
  // copy of the run controls; the copies are kept, or synthesis would join them again.
  always_comb begin
    run_next.run_en = pipe_wrap_link.run_en;
    run_next.run_clear = pipe_wrap_link.run_clear;
    run_next.run_abort = pipe_wrap_link.run_abort;
  end

  assign start_next = pipe_wrap_link.run_en & pipe_wrap_link.lane_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hub_wrap_link <= '0;
      run_q <= '0;
      start_q <= '0;
      count_en_q <= 1'b0;
      count_clear_q <= 1'b0;
    end else begin
      hub_wrap_link <= pipe_wrap_link;
      for (int unsigned unit = 0; unit < UNITS; unit++) begin
        run_q[unit] <= run_next;
      end
      start_q <= {START_UNITS{start_next}};
      count_en_q <= pipe_wrap_link.run_en;
      count_clear_q <= pipe_wrap_link.run_clear;
    end
  end

  assign run_en = run_q[UNIT_WRAP].run_en;
  assign run_clear = run_q[UNIT_WRAP].run_clear;
  assign run_abort = run_q[UNIT_WRAP].run_abort;
  assign lane_start = start_q[UNIT_WRAP];

  // run count W
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count_q <= '0;
    end else if (count_clear_q) begin
      run_count_q <= '0;
    end else if (count_en_q) begin
      run_count_q <= run_count_q + 1'b1;
    end
  end

  // program and settings capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open_q <= 1'b0;
    end else if (run_clear) begin
      load_open_q <= 1'b1;
    end else if (lane_start || run_abort) begin
      load_open_q <= 1'b0;
    end
  end

  assign load_en = load_open_q & hub_wrap_link.load_valid;
  assign load_settings = gmb_load_settings_t'(hub_wrap_link.load_data);
  assign load_range = gmb_load_range_t'(hub_wrap_link.load_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_q <= '0;
      settings_q <= '0;
    end else if (load_en) begin
      if (hub_wrap_link.load_index < LOAD_IDX_SETTINGS) begin
        prog_q.elems[hub_wrap_link.load_index[ELEM_IDX_W-1:0]] <= gmb_elem_t'(hub_wrap_link.load_data);
      end
      if (hub_wrap_link.load_index == LOAD_IDX_SETTINGS) begin
        prog_q.elem_count <= load_settings.elem_count;
        settings_q.bg <= load_settings.bg;
        settings_q.col_fast <= load_settings.col_fast;
        settings_q.either_down <= load_settings.either_down;
        settings_q.walk_passes <= load_settings.walk_passes;
        if (ECC) begin
          settings_q.ecc <= load_settings.ecc;
        end
      end
      if (hub_wrap_link.load_index == LOAD_IDX_RANGE) begin
        settings_q.row_first <= load_range.row_first;
        settings_q.row_last  <= load_range.row_last;
      end
    end
  end

  // lane
  gmb_lane #(
      .CFG(CFG),
      .LINK_STAGES(LINK_STAGES)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .wrap_lane_issue_run(run_q[UNIT_ISSUE]),
      .wrap_lane_start(start_q[UNIT_ISSUE]),
      .wrap_lane_compare_run(run_q[UNIT_COMPARE]),
      .wrap_lane_fifo_run(run_q[UNIT_FIFO]),
      .wrap_lane_prog(prog_q),
      .wrap_lane_settings(settings_q),
      .wrap_lane_run_count(run_count_q),
      .lane_wrap_last(lane_wrap_last),
      .lane_collar_ce(lane_collar_ce),
      .lane_collar_we(lane_collar_we),
      .lane_collar_addr(lane_collar_addr),
      .lane_collar_wdata(lane_collar_wdata),
      .lane_collar_inject(lane_collar_inject),
      .lane_collar_re(lane_collar_re),
      .lane_collar_raddr(lane_collar_raddr),
      .lane_collar_pop(lane_collar_pop),
      .collar_lane_rdata(collar_lane_rdata),
      .collar_lane_syndrome(collar_lane_syndrome),
      .collar_lane_class(collar_lane_class),
      .lane_wrap_push(lane_wrap_push),
      .lane_wrap_push_entry(lane_wrap_push_entry),
      .wrap_lane_fail_pop(fail_send),
      .lane_wrap_fail_head(lane_wrap_fail_head),
      .lane_wrap_fifo_empty(lane_wrap_fifo_empty),
      .lane_wrap_fifo_low(lane_wrap_fifo_low)
  );

  // finish countdown from the last issue cycle
  assign finish_now = run_en && (finish_wait_q == FINISH_WAIT_W'(1)) && !run_clear && !run_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_wait_q <= '0;
    end else if (run_clear || run_abort) begin
      finish_wait_q <= '0;
    end else if (run_en) begin
      if (lane_wrap_last) begin
        finish_wait_q <= FINISH_WAIT_W'(FINISH_WAIT);
      end else if (finish_wait_q != '0) begin
        finish_wait_q <= finish_wait_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_finish_q <= 1'b0;
      lane_busy_q   <= 1'b0;
      lane_fail_q   <= 1'b0;
    end else begin
      lane_finish_q <= finish_now;
      if (run_clear || run_abort || finish_now) begin
        lane_busy_q <= 1'b0;
      end else if (lane_start) begin
        lane_busy_q <= 1'b1;
      end
      if (run_clear) begin
        lane_fail_q <= 1'b0;
      end else if (lane_wrap_push && !lane_wrap_push_entry.info) begin
        lane_fail_q <= 1'b1;
      end
    end
  end

  // credits and the fail word
  assign fail_send = !lane_wrap_fifo_empty && (credit_q != '0) && !run_clear && !run_abort;

  // The pool goes back with every credit home, so no entry of the holder can still be in
  // the controller's pool slots. A busy holder keeps it until another lane waits for it.
  assign pool_release = pool_held_q && lane_wrap_fifo_empty &&
      (credit_q == CREDIT_W'(ROUND_TRIP)) && (!lane_busy_q || hub_wrap_link.pool_wait) &&
      !run_clear && !run_abort;

  always_comb begin
    credit_gain = CREDIT_W'(hub_wrap_link.fail_credit);
    if (hub_wrap_link.pool_grant) begin
      credit_gain = credit_gain + CREDIT_W'(POOL_CREDITS);
    end
    credit_loss = CREDIT_W'(fail_send);
    if (pool_release) begin
      credit_loss = credit_loss + CREDIT_W'(POOL_CREDITS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
      pool_held_q <= 1'b0;
    end else if (run_clear) begin
      credit_q <= CREDIT_W'(FAIL_CREDITS);
      pool_held_q <= 1'b0;
    end else begin
      if (credit_gain != credit_loss) begin
        credit_q <= credit_q + credit_gain - credit_loss;
      end
      if (hub_wrap_link.pool_grant) begin
        pool_held_q <= 1'b1;
      end else if (pool_release) begin
        pool_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_release_q <= 1'b0;
    end else begin
      pool_release_q <= pool_release;
    end
  end

  // pool wanted once an own credit is out and another entry waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_want_q <= 1'b0;
    end else if (run_clear || run_abort || !lane_busy_q || pool_held_q ||
                 hub_wrap_link.pool_grant) begin
      pool_want_q <= 1'b0;
    end else if (!lane_wrap_fifo_empty && (credit_q < CREDIT_W'(FAIL_CREDITS))) begin
      pool_want_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid_q <= 1'b0;
      fail_q <= '0;
    end else begin
      fail_valid_q <= fail_send;
      if (fail_send) begin
        fail_q <= lane_wrap_fail_head;
      end
    end
  end

  // Mark is taken from the state before this clk's send and push. It lags by one clk,
  // which keeps it a lower bound on every stamp still to come.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
      mark_inf_q <= 1'b1;
    end else if (run_clear) begin
      mark_q <= '0;
      mark_inf_q <= 1'b0;
    end else begin
      mark_q <= lane_wrap_fifo_empty ? run_count_q : lane_wrap_fail_head.stamp;
      mark_inf_q <= lane_wrap_fifo_empty && !collar_wrap_test_mode;
    end
  end

  // A run in a coded mode leaves the analysis out, since its fails are not the cells'. The
  // mode is loaded before the lane starts and holds until the next run's load.
  assign run_not_analysed = ECC && (settings_q.ecc != ECC_RAW);

  // redundancy analysis and the repair segment
  if (HAS_SPARES) begin : g_repair
    gmb_repair_t seg_bira_in_use;

    gmb_bira #(
        .CFG(CFG)
    ) u_bira (
        .clk(clk),
        .rst_n(rst_n),
        .wrap_bira_run_en(run_q[UNIT_ANALYZER].run_en),
        .wrap_bira_run_clear(run_q[UNIT_ANALYZER].run_clear),
        .wrap_bira_abort(run_q[UNIT_ANALYZER].run_abort),
        .wrap_bira_finish(finish_now),
        .wrap_bira_not_analysed(run_not_analysed),
        .lane_bira_fail_valid(lane_wrap_push),
        .lane_bira_fail(lane_wrap_push_entry),
        .seg_bira_in_use(seg_bira_in_use),
        .bira_wrap_result(bira_result)
    );

    gmb_repair_seg #(
        .CFG(CFG)
    ) u_repair_seg (
        .clk(clk),
        .rst_n(rst_n),
        .func_rst_n(func_rst_n),
        .win_rst_n(win_rst_n),
        .wrap_seg_hold(collar_wrap_win_stall),
        .wrap_seg_shift(hub_wrap_link.repair_shift),
        .wrap_seg_si(hub_wrap_link.repair_si),
        .wrap_seg_capture(hub_wrap_link.repair_capture),
        .wrap_seg_update(hub_wrap_link.repair_update),
        .wrap_seg_update_all(hub_wrap_link.repair_update_all),
        .bira_seg_result(bira_result),
        .seg_wrap_so(seg_wrap_so),
        .seg_wrap_loaded(seg_wrap_loaded),
        .seg_bira_in_use(seg_bira_in_use),
        .seg_mem_repair(mem_repair)
    );
  end else begin : g_no_repair
    logic bira_done_q;
    logic bira_not_analysed_q;
    logic repair_unused;

    // without spares the verdict is the lane's go/no-go, or not analysed in a coded mode
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bira_done_q <= 1'b0;
        bira_not_analysed_q <= 1'b0;
      end else if (run_q[UNIT_ANALYZER].run_clear || run_q[UNIT_ANALYZER].run_abort) begin
        bira_done_q <= 1'b0;
        bira_not_analysed_q <= 1'b0;
      end else if (finish_now) begin
        bira_done_q <= 1'b1;
        bira_not_analysed_q <= run_not_analysed;
      end
    end

    always_comb begin
      bira_result = '0;
      bira_result.done = bira_done_q;
      bira_result.not_analysed = bira_not_analysed_q;
      bira_result.repairable = bira_done_q && !bira_not_analysed_q && !lane_fail_q;
    end

    assign seg_wrap_so = 1'b0;
    assign seg_wrap_loaded = 1'b1;
    assign mem_repair = '0;
    assign repair_unused = ^{
        run_q[UNIT_ANALYZER].run_en,
        hub_wrap_link.repair_shift,
        hub_wrap_link.repair_capture,
        hub_wrap_link.repair_update,
        hub_wrap_link.repair_update_all,
        hub_wrap_link.repair_si,
        lane_wrap_push_entry,
        collar_wrap_win_stall
    };
  end

  // power-up hold, set by the owner's reset until the macro's power-up test has finished
  if (POWERUP_HOLD) begin : g_powerup_hold
    localparam int unsigned HOLD_GUARD = LINK_STAGES + 4;
    localparam int unsigned HOLD_GUARD_W = $clog2(HOLD_GUARD + 1);

    logic [HOLD_GUARD_W-1:0] hold_guard_q;

    // A release pulse that was already on the link when the owner's reset came belongs to
    // the run before it, so releases are ignored until the link has emptied.
    always_ff @(posedge clk or negedge func_rst_n) begin
      if (!func_rst_n) begin
        hold_guard_q <= HOLD_GUARD_W'(HOLD_GUARD);
      end else if (hold_guard_q != '0) begin
        hold_guard_q <= hold_guard_q - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge func_rst_n) begin
      if (!func_rst_n) begin
        powerup_hold_q <= 1'b1;
      end else if (hub_wrap_link.powerup_release && (hold_guard_q == '0)) begin
        powerup_hold_q <= 1'b0;
      end
    end
  end else begin : g_no_powerup_hold
    assign powerup_hold_q = 1'b0;
  end

  assign wrap_collar_hold = !seg_wrap_loaded || powerup_hold_q;

  // collar
  gmb_collar #(
      .CFG(CFG),
      .SAFETY(SAFETY)
  ) u_collar (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .win_rst_n(win_rst_n),
      .wrap_collar_hold(wrap_collar_hold),
      .win_req(win_req),
      .win_gnt(win_gnt),
      .win_collar(hub_wrap_win),
      .collar_win(wrap_hub_win),
      .collar_wrap_win_stall(collar_wrap_win_stall),
      .wrap_collar_run_en(run_q[UNIT_COLLAR].run_en),
      .wrap_collar_run_clear(run_q[UNIT_COLLAR].run_clear),
      .wrap_collar_abort(run_q[UNIT_COLLAR].run_abort),
      .wrap_collar_finish(finish_now),
      .collar_wrap_test_mode(collar_wrap_test_mode),
      .wrap_collar_ecc_mode(settings_q.ecc),
      .lane_collar_ce(lane_collar_ce),
      .lane_collar_we(lane_collar_we),
      .lane_collar_addr(lane_collar_addr),
      .lane_collar_wdata(lane_collar_wdata),
      .lane_collar_inject(lane_collar_inject),
      .lane_collar_re(lane_collar_re),
      .lane_collar_raddr(lane_collar_raddr),
      .lane_collar_pop(lane_collar_pop),
      .collar_lane_rdata(collar_lane_rdata),
      .collar_lane_syndrome(collar_lane_syndrome),
      .collar_lane_class(collar_lane_class),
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
      .collar_wrap_ecc_event(collar_wrap_ecc_event),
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

  // Functional ecc events, registered once on their way to the link. The error record is on
  // rst_n, so these flops are too, and the link word is known from reset.
  if (ECC) begin : g_ecc_event
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ecc_event_q <= '0;
      end else begin
        ecc_event_q.valid <= collar_wrap_ecc_event.valid;
        if (collar_wrap_ecc_event.valid) begin
          ecc_event_q.uncorrectable <= collar_wrap_ecc_event.uncorrectable;
          ecc_event_q.addr <= collar_wrap_ecc_event.addr;
          ecc_event_q.syndrome <= collar_wrap_ecc_event.syndrome;
        end
      end
    end
  end else begin : g_no_ecc_event
    logic ecc_event_unused;

    assign ecc_event_q = '0;
    assign ecc_event_unused = ^collar_wrap_ecc_event;
  end

  // up word
  always_comb begin
    wrap_hub_link = '0;
    wrap_hub_link.fail_valid = fail_valid_q;
    wrap_hub_link.fail = fail_q;
    wrap_hub_link.mark = mark_q;
    wrap_hub_link.mark_inf = mark_inf_q;
    wrap_hub_link.fifo_low = lane_wrap_fifo_low;
    wrap_hub_link.lane_busy = lane_busy_q;
    wrap_hub_link.pool_want = pool_want_q;
    wrap_hub_link.pool_release = pool_release_q;
    wrap_hub_link.lane_finish = lane_finish_q;
    wrap_hub_link.finish_low = lane_finish_q ? run_count_q[STAMP_LOW_W-1:0] : '0;
    wrap_hub_link.lane_fail = lane_fail_q;
    wrap_hub_link.repair_loaded = seg_wrap_loaded;
    wrap_hub_link.repair_so = seg_wrap_so;
    wrap_hub_link.func_hold = wrap_collar_hold;
    wrap_hub_link.ecc_event = ecc_event_q;
    wrap_hub_link.bira = bira_result;
  end

  assign link_unused = ^{
      hub_wrap_link.run_en,
      hub_wrap_link.run_clear,
      hub_wrap_link.run_abort,
      hub_wrap_link.lane_start,
      hub_wrap_link.powerup_release,
      load_settings.reserved_hi,
      load_settings.reserved_lo,
      load_settings.ecc,
      load_range.reserved_hi,
      load_range.reserved_lo,
      MACRO_INDEX[0]
  };

endmodule
