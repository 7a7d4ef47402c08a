module tb_gmb_controller;
  import gmb_pkg::*;

  parameter int unsigned LOG_DEPTH = 5;
  parameter int unsigned LINK_STAGES = 1;
  parameter int unsigned RUNS = 40;
  parameter int unsigned TIMEOUT = 40000;

  localparam int unsigned NUM_MACROS = 18;
  localparam int unsigned LANES = 4;
  localparam int unsigned MAX_FAILS = 40;
  localparam int unsigned KEY_W = STAMP_W + MACRO_IDX_W;
  localparam int unsigned ROUND_TRIP = fail_round_trip(LINK_STAGES);
  localparam int unsigned POOL_CREDITS = fail_pool_credits(LINK_STAGES);

  // Macros 3 and 11 belong to controller 1, so controller 0 has all sixteen lanes. The
  // modelled lanes sit at lane positions 1, 2, 9 and 15, two in one merge group and two
  // in others, and the remaining lanes stay idle.
  localparam logic [NUM_MACROS-1:0] FOREIGN = NUM_MACROS'((1 << 3) | (1 << 11));
  localparam int LANE_MACRO[LANES] = '{1, 2, 10, 17};

  function automatic gmb_macro_cfg_t [NUM_MACROS-1:0] macro_cfg();
    gmb_macro_cfg_t [NUM_MACROS-1:0] cfg = '0;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      cfg[macro].ctrl = FOREIGN[macro] ? CTRL_IDX_W'(1) : '0;
      cfg[macro].depth = DEPTH_W'(64);
      cfg[macro].width = WIDTH_W'(8);
      cfg[macro].read_latency = RL_W'(1);
      cfg[macro].weight = WEIGHT_W'(1);
    end
    return cfg;
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sched_ctrl_run_clear;
  gmb_algo_e sched_ctrl_algo = ALGO_MARCH_CM;
  gmb_settings_t sched_ctrl_settings = '0;
  logic sched_ctrl_abort;
  logic sched_ctrl_log_clear_next;
  logic ctrl_sched_load_done;
  logic ctrl_wrap_load_valid;
  logic [LOAD_IDX_W-1:0] ctrl_wrap_load_index;
  logic [LOAD_DATA_W-1:0] ctrl_wrap_load_data;
  logic [NUM_MACROS-1:0] ctrl_wrap_fail_credit;
  logic [NUM_MACROS-1:0] ctrl_wrap_pool_grant;
  logic [NUM_MACROS-1:0] ctrl_wrap_pool_wait;
  gmb_link_up_t [NUM_MACROS-1:0] wrap_ctrl_link;
  logic ctrl_sched_drained;
  logic ctrl_sched_log_blocked;
  gmb_prog_wr_t access_ctrl_prog_wr = '0;
  logic [PROG_IDX_W-1:0] access_ctrl_prog_sel_index = '0;
  logic [PROG_WORD_W-1:0] ctrl_access_prog_rdata;
  logic ctrl_sched_prog_concurrent;
  logic access_ctrl_log_pop = 1'b0;
  gmb_log_head_t ctrl_access_log_head;

  always #1 clk = !clk;

  // The controller takes its log clear one cycle ahead as well, so run_clear and abort are
  // driven a cycle early and registered here.
  logic run_clear_next = 1'b0;
  logic abort_next = 1'b0;

  always_ff @(posedge clk) begin
    sched_ctrl_run_clear <= run_clear_next;
    sched_ctrl_abort <= abort_next;
  end

  assign sched_ctrl_log_clear_next = run_clear_next || abort_next;

  gmb_controller #(
      .CTRL_INDEX (0),
      .NUM_MACROS (NUM_MACROS),
      .MACRO_CFG  (macro_cfg()),
      .LOG_DEPTH  (LOG_DEPTH),
      .LINK_STAGES(LINK_STAGES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_ctrl_run_clear(sched_ctrl_run_clear),
      .sched_ctrl_algo(sched_ctrl_algo),
      .sched_ctrl_settings(sched_ctrl_settings),
      .sched_ctrl_abort(sched_ctrl_abort),
      .sched_ctrl_log_clear_next(sched_ctrl_log_clear_next),
      .ctrl_sched_load_done(ctrl_sched_load_done),
      .ctrl_wrap_load_valid(ctrl_wrap_load_valid),
      .ctrl_wrap_load_index(ctrl_wrap_load_index),
      .ctrl_wrap_load_data(ctrl_wrap_load_data),
      .ctrl_wrap_fail_credit(ctrl_wrap_fail_credit),
      .ctrl_wrap_pool_grant(ctrl_wrap_pool_grant),
      .ctrl_wrap_pool_wait(ctrl_wrap_pool_wait),
      .wrap_ctrl_link(wrap_ctrl_link),
      .ctrl_sched_drained(ctrl_sched_drained),
      .ctrl_sched_log_blocked(ctrl_sched_log_blocked),
      .access_ctrl_prog_wr(access_ctrl_prog_wr),
      .access_ctrl_prog_sel_index(access_ctrl_prog_sel_index),
      .ctrl_access_prog_rdata(ctrl_access_prog_rdata),
      .ctrl_sched_prog_concurrent(ctrl_sched_prog_concurrent),
      .access_ctrl_log_pop(access_ctrl_log_pop),
      .ctrl_access_log_head(ctrl_access_log_head)
  );

  // link stages in both directions
  gmb_link_up_t [NUM_MACROS-1:0] wrap_word_q;
  gmb_link_up_t [LINK_STAGES:0][NUM_MACROS-1:0] up_pipe;
  logic [LINK_STAGES:0][NUM_MACROS-1:0] credit_pipe;
  logic [LINK_STAGES:0][NUM_MACROS-1:0] grant_pipe;
  logic [LINK_STAGES:0][NUM_MACROS-1:0] wait_pipe;
  logic [LINK_STAGES:0] clear_pipe;

  assign up_pipe[0] = wrap_word_q;
  assign credit_pipe[0] = ctrl_wrap_fail_credit;
  assign grant_pipe[0] = ctrl_wrap_pool_grant;
  assign wait_pipe[0] = ctrl_wrap_pool_wait;
  assign clear_pipe[0] = sched_ctrl_run_clear;
  assign wrap_ctrl_link = up_pipe[LINK_STAGES];

  for (genvar stage = 1; stage <= LINK_STAGES; stage++) begin : g_link
    always_ff @(posedge clk) begin
      up_pipe[stage] <= up_pipe[stage-1];
      credit_pipe[stage] <= credit_pipe[stage-1];
      grant_pipe[stage] <= grant_pipe[stage-1];
      wait_pipe[stage] <= wait_pipe[stage-1];
      clear_pipe[stage] <= clear_pipe[stage-1];
    end
  end

  // lane models
  int unsigned fail_stamp[LANES][MAX_FAILS];
  int fail_count[LANES];
  bit lane_selected[LANES];
  int unsigned send_percent;
  int unsigned mark_slack;
  int unsigned pop_percent;
  int unsigned finish_delay;

  int sent_count[LANES];
  int credits[LANES];
  bit pool_held[LANES];
  int stream_lane;
  int grants_seen;
  bit lane_active[LANES];
  bit lane_idle[LANES];
  int idle_wait[LANES];
  int unsigned last_mark[LANES];
  int unsigned junk_stamp;

  gmb_log_t sent_entry[bit [KEY_W-1:0]];
  gmb_log_t popped[$];
  int errors = 0;

  function automatic bit [KEY_W-1:0] log_key(gmb_log_t entry);
    return {entry.fail.stamp, entry.macro};
  endfunction

  function automatic gmb_fail_t make_fail(int lane, int index);
    gmb_fail_t fail;
    fail = '0;
    fail.stamp = fail_stamp[lane][index];
    fail.addr = ADDR_W'($urandom);
    fail.row = ROW_W'($urandom);
    fail.col = COL_W'(lane);
    fail.elem = ELEM_IDX_W'($urandom);
    fail.op = OP_IDX_W'($urandom);
    fail.bg = gmb_bg_e'($urandom_range(5, 0));
    fail.walk = WALK_W'(index);
    fail.fail_bits = {$urandom, $urandom, $urandom, $urandom, $urandom};
    fail.concurrent = 1'($urandom);
    return fail;
  endfunction

  always @(posedge clk) begin
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      // unmodelled lanes stay idle, foreign macros send noise that controller 0 must ignore
      wrap_word_q[macro] <= '0;
      wrap_word_q[macro].mark_inf <= 1'b1;
      if (FOREIGN[macro]) begin
        wrap_word_q[macro].fail_valid <= ($urandom_range(99, 0) < 20);
        wrap_word_q[macro].fail.stamp <= junk_stamp;
        wrap_word_q[macro].mark <= STAMP_W'($urandom_range(3, 0));
        wrap_word_q[macro].mark_inf <= 1'b0;
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      automatic int macro = LANE_MACRO[lane];
      automatic int sent = sent_count[lane];
      automatic int credit = credits[lane] + int'(credit_pipe[LINK_STAGES][macro]);
      automatic bit held = pool_held[lane];
      automatic gmb_link_up_t word = '0;
      automatic int unsigned next_stamp;
      automatic int unsigned mark;

      if (grant_pipe[LINK_STAGES][macro]) begin
        if (held) begin
          $display("error: lane %0d granted the pool twice", lane);
          errors++;
        end
        credit += POOL_CREDITS;
        held = 1'b1;
        grants_seen++;
      end

      if (clear_pipe[LINK_STAGES]) begin
        credit = FAIL_CREDITS;
        held   = 1'b0;
      end

      if (lane_active[lane] && (sent < fail_count[lane]) && (credit > 0) &&
          ((lane == stream_lane) || ($urandom_range(
              99, 0
          ) < send_percent))) begin
        automatic gmb_log_t entry;
        word.fail_valid = 1'b1;
        word.fail = make_fail(lane, sent);
        entry.macro = MACRO_IDX_W'(macro);
        entry.fail = word.fail;
        sent_entry[log_key(entry)] = entry;
        sent++;
        credit--;
      end

      // the mark bounds whatever is still to come, below it by a random slack
      if (!lane_active[lane] || lane_idle[lane]) begin
        word.mark_inf = 1'b1;
        word.mark = STAMP_W'($urandom);
      end else if (sent < fail_count[lane]) begin
        next_stamp = fail_stamp[lane][sent];
        mark = next_stamp -
            ((next_stamp < mark_slack) ? next_stamp : $urandom_range(mark_slack, 0));
        word.mark = mark;
        last_mark[lane] <= mark;
      end else begin
        word.mark = last_mark[lane] + $urandom_range(mark_slack, 0);
        last_mark[lane] <= word.mark;
      end

      if (lane_active[lane] && !lane_idle[lane] && (sent >= fail_count[lane])) begin
        if (idle_wait[lane] == 0) begin
          lane_idle[lane] <= 1'b1;
        end else begin
          idle_wait[lane] <= idle_wait[lane] - 1;
        end
      end

      word.lane_busy = lane_active[lane] && !lane_idle[lane];
      word.pool_want = word.lane_busy && !held && (sent < fail_count[lane]) &&
          (credit < FAIL_CREDITS);

      // The pool goes back with every credit home, once the lane is idle or another lane
      // waits in a cycle that sends nothing.
      if (held && (credit == ROUND_TRIP) && !word.fail_valid && !clear_pipe[LINK_STAGES] &&
          ((!word.lane_busy && (sent >= fail_count[lane])) || wait_pipe[LINK_STAGES][macro]))
      begin
        word.pool_release = 1'b1;
        credit -= POOL_CREDITS;
        held = 1'b0;
      end

      wrap_word_q[macro] <= word;
      sent_count[lane] <= sent;
      credits[lane] <= credit;
      pool_held[lane] <= held;

      if (credit > (held ? ROUND_TRIP : FAIL_CREDITS)) begin
        $display("error: lane %0d holds %0d credits", lane, credit);
        errors++;
      end
    end
  end

  // random pops of the log head
  bit pop_enable = 1'b1;

  always @(posedge clk) begin
    access_ctrl_log_pop <= 1'b0;
    if (pop_enable && ctrl_access_log_head.valid && !access_ctrl_log_pop && ($urandom_range(
            99, 0
        ) < pop_percent)) begin
      access_ctrl_log_pop <= 1'b1;
      popped.push_back(ctrl_access_log_head.entry);
    end
    if (ctrl_access_log_head.level > LOG_DEPTH) begin
      $display("error: log level %0d over depth", ctrl_access_log_head.level);
      errors++;
    end
  end

  // The blocked level is modelled exactly from the edges. A word sent at edge s reaches
  // the slots at edge s + L + 1, a claim of the merge reaches the log level one edge after
  // it, and the full flag of cycle c is the level after edge c + 1 plus the pop of cycle c.
  // After an abort the dropped entries stay counted as sent, so the level must stay low.
  int blocked_seen = 0;
  int blocked_dropped = 0;
  int sent_history[$];
  int previous_popped = 0;
  bit previous_pop = 1'b0;
  bit previous_clear = 1'b0;
  bit previous_blocked = 1'b0;
  bit entries_dropped = 1'b0;

  always @(negedge clk) begin
    automatic int level = int'(ctrl_access_log_head.level);
    automatic int claimed = level + previous_popped;
    automatic int waiting = 0;
    automatic bit log_full = (level + int'(previous_pop)) == int'(LOG_DEPTH);
    automatic bit expected;

    if (sent_history.size() > LINK_STAGES + 1) begin
      waiting = sent_history[LINK_STAGES+1] - claimed;
    end
    expected = log_full && (waiting > 0) && !previous_clear && !entries_dropped;

    if (rst_n) begin
      if (ctrl_sched_log_blocked !== expected) begin
        $display("error: blocked %b, expected %b, log level %0d, %0d entries waiting",
                 ctrl_sched_log_blocked, expected, level, waiting);
        errors++;
      end
      blocked_seen += int'(ctrl_sched_log_blocked);
      blocked_dropped += int'(previous_blocked && previous_clear);
    end

    if (sched_ctrl_run_clear) begin
      entries_dropped = 1'b0;
    end else if (sched_ctrl_abort) begin
      entries_dropped = 1'b1;
    end
    previous_popped = popped.size();
    previous_pop = access_ctrl_log_pop;
    previous_clear = sched_ctrl_run_clear || sched_ctrl_abort;
    previous_blocked = ctrl_sched_log_blocked;
    sent_history.push_front(sent_entry.size());
    if (sent_history.size() > LINK_STAGES + 2) begin
      void'(sent_history.pop_back());
    end
  end

  // program store and load words
  gmb_elem_t [PROG_ELEMS-1:0] store_model;
  logic [ELEM_CNT_W-1:0] store_count_model;

  task automatic prog_write(input int unsigned ctrl, input int unsigned index,
                            input logic [PROG_WORD_W-1:0] data);
    @(negedge clk);
    access_ctrl_prog_wr = '{
        valid: 1'b1,
        ctrl: CTRL_IDX_W'(ctrl),
        index: PROG_IDX_W'(index),
        data: data
    };
    @(negedge clk);
    access_ctrl_prog_wr = '0;
    if (ctrl == 0) begin
      if (index < PROG_ELEMS) store_model[index] = data;
      else if (index == PROG_ELEMS) store_count_model = data[ELEM_CNT_W-1:0];
    end
  endtask

  task automatic check_store();
    for (int index = 0; index < 10; index++) begin
      logic [PROG_WORD_W-1:0] expect_word;
      expect_word = '0;
      if (index < PROG_ELEMS) expect_word = store_model[index];
      else if (index == PROG_ELEMS) expect_word = PROG_WORD_W'(store_count_model);
      @(negedge clk);
      access_ctrl_prog_sel_index = PROG_IDX_W'(index);
      #0.5;
      if (ctrl_access_prog_rdata !== expect_word) begin
        $display("error: store index %0d reads %h, expected %h", index, ctrl_access_prog_rdata,
                 expect_word);
        errors++;
      end
    end
  endtask

  // two-port March C- as element words: either(w0) up(r0,w1:r0) up(r1,w0:r1)
  // down(r0,w1:r0) down(r1,w0:r1) either(r0)
  localparam logic [7:0][PROG_WORD_W-1:0] MARCH_CM_2P_WORDS = {
    32'h0,
    32'h0,
    32'h0000_0022,
    32'h00C0_0941,
    32'h0080_0C41,
    32'h00C0_0940,
    32'h0080_0C40,
    32'h0000_0222
  };

  // a write with its concurrent-read enable, in a non-pause element below the count
  function automatic bit model_concurrent();
    for (int elem = 0; elem < int'(store_count_model) && elem < PROG_ELEMS; elem++) begin
      logic [PROG_WORD_W-1:0] word = store_model[elem];
      if (word[1:0] == 2'd3) continue;
      for (int op = 0; op < int'(word[7:5]); op++) begin
        if (word[9+2*op] && word[21+2*op]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the flag must hold in the cycle after the write, when a START can capture it
  task automatic check_flag(input string what);
    #0.5;
    if (ctrl_sched_prog_concurrent !== model_concurrent()) begin
      $display("error: %s: concurrent flag %b, expected %b", what, ctrl_sched_prog_concurrent,
               model_concurrent());
      errors++;
    end
  endtask

  task automatic expect_flag(input string what, input bit expected);
    if (model_concurrent() != expected) begin
      $display("error: %s: flag model gives %b", what, model_concurrent());
      errors++;
    end
    check_flag(what);
  endtask

  task automatic check_flag_cases();
    // concurrent-read bits on a read, past op_count, in a pause and past the count
    prog_write(0, PROG_ELEMS, 2);
    prog_write(0, 0, 32'h0020_0040 | 32'h0000_0100);
    expect_flag("enable on a read", 1'b0);
    prog_write(0, 1, 32'h0080_0020 | 32'h0000_0800);
    expect_flag("enable past op_count", 1'b0);
    prog_write(0, 1, 32'h0080_0C43);
    expect_flag("pause element", 1'b0);
    prog_write(0, 4, 32'h0080_0C40);
    expect_flag("element past the count", 1'b0);
    prog_write(0, PROG_ELEMS, 5);
    expect_flag("count raised over it", 1'b1);
    prog_write(0, 4, 32'h0000_0C40);
    expect_flag("element rewritten without it", 1'b0);
    prog_write(0, 2, 32'h0200_0000 | (32'h6 << 5) | 32'h0000_0800);
    expect_flag("enable without its write", 1'b0);
    prog_write(0, 3, 32'h2000_0000 | (32'h6 << 5) | 32'h0008_0000 | 32'h1);
    expect_flag("op 4 enable with an op 5 write", 1'b0);
    prog_write(0, 3, 32'h8000_0000 | (32'h6 << 5) | 32'h0008_0000 | 32'h1);
    expect_flag("op 5 write with enable", 1'b1);
    prog_write(0, 3, 32'h0);
    expect_flag("cleared", 1'b0);
    for (int index = 0; index < PROG_ELEMS; index++) begin
      prog_write(0, index, MARCH_CM_2P_WORDS[index]);
    end
    prog_write(0, PROG_ELEMS, 6);
    expect_flag("two-port March C- in the store", 1'b1);
  endtask

  function automatic logic [LOAD_DATA_W-1:0] load_word(int index);
    gmb_prog_t prog;
    logic [LOAD_DATA_W-1:0] word = '0;
    case (sched_ctrl_algo)
      ALGO_MARCH_X: prog = PROG_MARCH_X;
      ALGO_MARCH_CM_2P: begin
        prog.elems = MARCH_CM_2P_WORDS;
        prog.elem_count = 4'd6;
      end
      ALGO_PROG: begin
        prog.elems = store_model;
        prog.elem_count = store_count_model;
      end
      default: prog = PROG_MARCH_CM;
    endcase
    if (index < PROG_ELEMS) begin
      word = prog.elems[index];
    end else if (index == 8) begin
      word[3:0] = prog.elem_count;
      word[6:4] = sched_ctrl_settings.bg;
      word[7] = sched_ctrl_settings.col_fast;
      word[8] = sched_ctrl_settings.either_down;
      word[15:14] = sched_ctrl_settings.ecc;
      word[23:16] = sched_ctrl_settings.walk_passes;
    end else begin
      word[13:0]  = sched_ctrl_settings.row_first;
      word[29:16] = sched_ctrl_settings.row_last;
    end
    return word;
  endfunction

  // run_clear, then the ten load words on consecutive cycles and load_done after them
  task automatic start_run();
    sched_ctrl_algo <= gmb_algo_e'($urandom_range(3, 0));
    sched_ctrl_settings <= gmb_settings_t'({$urandom, $urandom});
    @(posedge clk);
    run_clear_next <= 1'b1;
    @(posedge clk);
    run_clear_next <= 1'b0;
    @(posedge clk);
    for (int index = 0; index < 10; index++) begin
      @(negedge clk);
      if (!ctrl_wrap_load_valid || (ctrl_wrap_load_index != LOAD_IDX_W'(index)) ||
          (ctrl_wrap_load_data != load_word(
              index
          )) || ctrl_sched_load_done) begin
        $display("error: load word %0d: valid %b index %0d data %h done %b, expected data %h",
                 index, ctrl_wrap_load_valid, ctrl_wrap_load_index, ctrl_wrap_load_data,
                 ctrl_sched_load_done, load_word(index));
        errors++;
      end
      @(posedge clk);
    end
    @(negedge clk);
    if (ctrl_wrap_load_valid || !ctrl_sched_load_done) begin
      $display("error: load words did not end with load_done");
      errors++;
    end
  endtask

  task automatic plan_run();
    int unsigned active;
    do begin
      active = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_selected[lane] = ($urandom_range(99, 0) < 75);
        active += lane_selected[lane];
      end
    end while (active < 2);

    send_percent = $urandom_range(100, 20);
    mark_slack   = $urandom_range(4, 0);
    pop_percent  = (($urandom_range(2, 0) == 0) ? 5 : $urandom_range(100, 20));
    finish_delay = $urandom_range(6, 0);
    for (int lane = 0; lane < LANES; lane++) begin
      automatic int unsigned stamp = $urandom_range(6, 0);
      fail_count[lane] = lane_selected[lane] ? $urandom_range(MAX_FAILS, 0) : 0;
      for (int index = 0; index < fail_count[lane]; index++) begin
        fail_stamp[lane][index] = stamp;
        stamp += 1 + $urandom_range(3, 0);
      end
    end

    // In one run of four a lane fails in every cycle and sends whenever it has a credit,
    // while another lane fails once, so the single fail needs its own credits.
    stream_lane = -1;
    if ($urandom_range(3, 0) == 0) begin
      automatic int single = 0;
      stream_lane = $urandom_range(LANES - 1, 0);
      single = (stream_lane + 1 + $urandom_range(LANES - 2, 0)) % LANES;
      lane_selected[stream_lane] = 1'b1;
      lane_selected[single] = 1'b1;
      fail_count[stream_lane] = MAX_FAILS;
      for (int index = 0; index < MAX_FAILS; index++) begin
        fail_stamp[stream_lane][index] = 2 + index;
      end
      fail_count[single] = 1;
      fail_stamp[single][0] = $urandom_range(MAX_FAILS, 2);
    end
  endtask

  // every sent entry exactly once, in (stamp, macro) order
  task automatic check_log(input int run, input bit complete);
    bit [KEY_W-1:0] key;
    int index = 0;
    bit [KEY_W-1:0] last_key = '0;
    if (complete) begin
      if (popped.size() != sent_entry.size()) begin
        $display("error: run %0d: %0d entries logged, %0d sent", run, popped.size(),
                 sent_entry.size());
        errors++;
      end
      if (sent_entry.first(key)) begin
        do begin
          if ((index < popped.size()) && (popped[index] !== sent_entry[key])) begin
            $display(
                "error: run %0d: log entry %0d is macro %0d stamp %0d, expected macro %0d stamp %0d",
                run, index, popped[index].macro, popped[index].fail.stamp, sent_entry[key].macro,
                sent_entry[key].fail.stamp);
            errors++;
          end
          index++;
        end while (sent_entry.next(
            key
        ));
      end
    end else begin
      foreach (popped[entry]) begin
        if (!sent_entry.exists(
                log_key(popped[entry])
            ) || (popped[entry] !== sent_entry[log_key(
                popped[entry]
            )]) || ((entry > 0) && (log_key(
                popped[entry]
            ) <= last_key))) begin
          $display("error: aborted run %0d: log entry %0d out of order or unknown", run, entry);
          errors++;
        end
        last_key = log_key(popped[entry]);
      end
    end
  endtask

  task automatic wait_drained(input int run);
    int cycles = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      while (!lane_idle[lane]) @(negedge clk);
    end
    // words sent before the lanes went idle are still on the link
    repeat (LINK_STAGES + 3) @(negedge clk);
    while (!(ctrl_sched_drained && !ctrl_access_log_head.valid &&
             (ctrl_access_log_head.level == 0))) begin
      @(negedge clk);
      cycles++;
      if (cycles > TIMEOUT) begin
        $display("error: run %0d: no drain after %0d cycles, %0d of %0d logged", run, cycles,
                 popped.size(), sent_entry.size());
        errors++;
        $finish;
      end
    end
  endtask

  int total_entries = 0;

  initial begin
    #(RUNS * TIMEOUT * 2);
    $display("error: watchdog expired");
    $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      sent_count[lane] = 0;
      credits[lane] = FAIL_CREDITS;
      pool_held[lane] = 1'b0;
      lane_active[lane] = 1'b0;
      lane_idle[lane] = 1'b1;
      idle_wait[lane] = 0;
      last_mark[lane] = 0;
    end
    junk_stamp = 0;
    stream_lane = -1;
    grants_seen = 0;
    send_percent = 50;
    mark_slack = 0;
    pop_percent = 50;
    store_model = PROG_MARCH_CM.elems;
    store_count_model = PROG_MARCH_CM.elem_count;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // reset contents, a write to another controller, then a loaded program
    check_store();
    check_flag("reset");
    prog_write(1, 3, 32'hDEAD_BEEF);
    check_store();
    check_flag_cases();
    check_store();
    for (int index = 0; index < PROG_ELEMS; index++) begin
      prog_write(0, index, $urandom);
      check_flag("random element");
    end
    prog_write(0, PROG_ELEMS, $urandom_range(8, 1));
    check_flag("random count");
    prog_write(0, 12, 32'h1234_5678);
    check_store();

    for (int run = 0; run < RUNS; run++) begin
      automatic bit abort_run = (run % 7 == 6);
      @(negedge clk);
      for (int lane = 0; lane < LANES; lane++) lane_active[lane] = 1'b0;
      plan_run();
      sent_entry.delete();
      popped.delete();
      start_run();

      // the lanes see run_clear after the link stages and start at random times
      for (int lane = 0; lane < LANES; lane++) begin
        sent_count[lane]  = 0;
        lane_active[lane] = lane_selected[lane];
        lane_idle[lane]   = !lane_selected[lane];
        idle_wait[lane]   = finish_delay;
        last_mark[lane]   = 0;
      end

      if (abort_run) begin
        repeat ($urandom_range(60, 1)) @(posedge clk);
        abort_next <= 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          lane_active[lane] = 1'b0;
          lane_idle[lane]   = 1'b1;
        end
        // the scheduler holds the abort for 2L + 4 cycles, while words of the aborted run
        // are still on the links
        repeat (2 * LINK_STAGES + 4) @(posedge clk);
        abort_next <= 1'b0;
      end

      wait_drained(run);
      // the last credits and the release are still on the link
      repeat (2 * LINK_STAGES + 6) @(posedge clk);
      check_log(run, !abort_run);
      for (int lane = 0; lane < LANES; lane++) begin
        if (!abort_run && ((credits[lane] != FAIL_CREDITS) || pool_held[lane])) begin
          $display("error: run %0d: lane %0d ends with %0d credits, pool held %0b", run, lane,
                   credits[lane], pool_held[lane]);
          errors++;
        end
      end
      total_entries += popped.size();
      junk_stamp += 1000;
    end

    $display(
        "runs %0d, entries %0d, pool grants %0d, blocked cycles %0d, dropped while blocked %0d",
        RUNS, total_entries, grants_seen, blocked_seen, blocked_dropped);
    $display("log depth %0d, link stages %0d", LOG_DEPTH, LINK_STAGES);
    if (blocked_seen == 0) begin
      $display("error: no entry was ever held back by a full log");
      errors++;
    end
    if (grants_seen == 0) begin
      $display("error: the pool was never granted");
      errors++;
    end
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
