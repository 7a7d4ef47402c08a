module tb_online
  import gmb_pkg::*;
  import tb_online_pkg::*;
#(
    parameter int unsigned LINK_STAGES = 1
);

  localparam int unsigned CTRL = 0;
  localparam int unsigned WATCHDOG = 3_000_000;
  localparam gmb_online_cfg_t CFG_RESET = '{
      enable: '0,
      words: 7'd16,
      interval: 24'd4096,
      timeout: 16'd256,
      macro_en: '0
  };

  typedef enum int {
    GNT_NORMAL,
    GNT_EAGER,
    GNT_NEVER,
    GNT_LATE,
    GNT_DROP,
    GNT_ALWAYS
  } gnt_mode_e;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned errors = 0;
  int unsigned cycle = 0;
  string test_name;

  // pin resets and the hub's synchronized levels
  logic rst_n = 1'b0;
  logic func_rst_n = 1'b0;
  logic hub_rst_n;
  logic hub_func_rst_n;
  logic win_rst_n;

  gmb_reset_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_rst_n(hub_rst_n)
  );

  gmb_reset_sync u_func_rst_sync (
      .clk(clk),
      .rst_n(func_rst_n),
      .sync_rst_n(hub_func_rst_n)
  );

  gmb_reset_sync u_win_rst_sync (
      .clk(clk),
      .rst_n(rst_n | func_rst_n),
      .sync_rst_n(win_rst_n)
  );

  // online registers, which return to their reset values with rst_n
  gmb_online_cfg_t cfg;
  gmb_online_cfg_t cfg_next;
  logic cfg_write = 1'b0;
  logic active = 1'b0;

  always_ff @(posedge clk or negedge hub_rst_n) begin
    if (!hub_rst_n) begin
      cfg <= CFG_RESET;
    end else if (cfg_write) begin
      cfg <= cfg_next;
    end
  end

  // engine
  logic online_busy;
  logic [NUM_MACROS-1:0] win_req;
  logic [NUM_MACROS-1:0] win_gnt;
  gmb_win_down_t online_win;
  logic [MACRO_IDX_W-1:0] online_win_macro;
  gmb_win_up_t [NUM_MACROS-1:0] hub_win_up;
  logic fault_valid;
  gmb_fault_rec_t fault_rec;
  gmb_online_status_t status;

  gmb_online #(
      .CTRL_INDEX (CTRL),
      .NUM_MACROS (NUM_MACROS),
      .MACRO_CFG  (MACRO_CFG),
      .LINK_STAGES(LINK_STAGES)
  ) u_dut (
      .clk(clk),
      .rst_n(hub_rst_n),
      .func_rst_n(hub_func_rst_n),
      .win_rst_n(win_rst_n),
      .access_online_cfg(cfg),
      .hub_online_held('0),
      .sched_online_active(active),
      .online_sched_busy(online_busy),
      .online_win_req(win_req),
      .win_gnt(win_gnt),
      .online_hub_win(online_win),
      .online_hub_win_macro(online_win_macro),
      .wrap_online_win(hub_win_up),
      .online_fault_valid(fault_valid),
      .online_fault_rec(fault_rec),
      .online_access_status(status)
  );

  // links, collars and macros
  logic [NUM_MACROS-1:0] run_clear = '0;
  logic [NUM_MACROS-1:0] run_abort = '0;
  logic [NUM_MACROS-1:0] test_mode;
  logic [NUM_MACROS-1:0] func_ce;
  logic [NUM_MACROS-1:0] func_we;
  logic [NUM_MACROS-1:0][ADDR_W-1:0] func_addr;
  logic [NUM_MACROS-1:0][DATA_W-1:0] func_wdata;
  logic [NUM_MACROS-1:0][DATA_W-1:0] func_mask;
  logic [NUM_MACROS-1:0][DATA_W-1:0] func_rdata;
  logic [NUM_MACROS-1:0] func_stall;
  logic [NUM_MACROS-1:0] mem_ce;
  logic [NUM_MACROS-1:0] mem_we;
  logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_addr;
  logic [NUM_MACROS-1:0][DATA_W-1:0] mem_wdata;
  logic [NUM_MACROS-1:0][DATA_W-1:0] mem_mask;
  logic [NUM_MACROS-1:0][DATA_W-1:0] mem_rdata;

  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    gmb_win_down_t hub_win_down;
    gmb_win_down_t wrap_win_down;
    gmb_win_up_t wrap_win_up;
    logic [DATA_W-1:0] lane_rdata;

    assign hub_win_down = (online_win_macro == MACRO_IDX_W'(macro)) ? online_win : '0;

    gmb_pipe #(
        .WIDTH ($bits(gmb_win_down_t)),
        .STAGES(LINK_STAGES)
    ) u_down_pipe (
        .clk(clk),
        .rst_n(win_rst_n),
        .pipe_in(hub_win_down),
        .pipe_out(wrap_win_down)
    );

    gmb_pipe #(
        .WIDTH ($bits(gmb_win_up_t)),
        .STAGES(LINK_STAGES)
    ) u_up_pipe (
        .clk(clk),
        .rst_n(win_rst_n),
        .pipe_in(wrap_win_up),
        .pipe_out(hub_win_up[macro])
    );

    gmb_collar #(
        .CFG(MACRO_CFG[macro]),
        .SAFETY(1'b1)
    ) u_collar (
        .clk(clk),
        .rst_n(hub_rst_n),
        .win_rst_n(win_rst_n),
        .wrap_collar_hold(1'b0),
        .win_req(win_req[macro]),
        .win_gnt(win_gnt[macro]),
        .win_collar(wrap_win_down),
        .collar_win(wrap_win_up),
        .wrap_collar_run_en(1'b0),
        .wrap_collar_run_clear(run_clear[macro]),
        .wrap_collar_abort(run_abort[macro]),
        .wrap_collar_finish(1'b0),
        .collar_wrap_test_mode(test_mode[macro]),
        .lane_collar_ce(1'b0),
        .lane_collar_we(1'b0),
        .lane_collar_addr('0),
        .lane_collar_wdata('0),
        .lane_collar_pop(1'b0),
        .collar_lane_rdata(lane_rdata),
        .func_ce(func_ce[macro]),
        .func_we(func_we[macro]),
        .func_addr(func_addr[macro]),
        .func_wdata(func_wdata[macro]),
        .func_mask(func_mask[macro]),
        .func_rdata(func_rdata[macro]),
        .func_stall(func_stall[macro]),
        .mem_ce(mem_ce[macro]),
        .mem_we(mem_we[macro]),
        .mem_addr(mem_addr[macro]),
        .mem_wdata(mem_wdata[macro]),
        .mem_mask(mem_mask[macro]),
        .mem_rdata(mem_rdata[macro])
    );
  end

  // behavioural macros with one fault each at most; copy 1 is the reference's
  logic [DATA_W-1:0] store[2][NUM_MACROS][MAX_DEPTH];
  tb_fault_t fault[NUM_MACROS];
  logic [NUM_MACROS-1:0][1:0] read_valid_q;
  logic [NUM_MACROS-1:0][1:0][DATA_W-1:0] read_data_q;
  logic [NUM_MACROS-1:0][DATA_W-1:0] garbage_q;

  function automatic logic [DATA_W-1:0] store_read(int unsigned copy, int unsigned macro,
                                                   int unsigned addr);
    logic [DATA_W-1:0] word = store[copy][macro][addr];
    if (addr == fault[macro].addr) begin
      if (fault[macro].kind == CELL_SA0) word[fault[macro].bit_index] = 1'b0;
      if (fault[macro].kind == CELL_SA1) word[fault[macro].bit_index] = 1'b1;
    end
    return word & width_mask(macro);
  endfunction

  function automatic void store_write(int unsigned copy, int unsigned macro, int unsigned addr,
                                      logic [DATA_W-1:0] data, logic [DATA_W-1:0] mask);
    logic [DATA_W-1:0] old_word = store[copy][macro][addr];
    logic [DATA_W-1:0] new_word = ((old_word & ~mask) | (data & mask)) & width_mask(macro);
    int unsigned bit_index = fault[macro].bit_index;
    case (fault[macro].kind)
      CELL_TF_UP: begin
        if (addr == fault[macro].addr && !old_word[bit_index] && new_word[bit_index]) begin
          new_word[bit_index] = 1'b0;
        end
      end
      CELL_TF_DOWN: begin
        if (addr == fault[macro].addr && old_word[bit_index] && !new_word[bit_index]) begin
          new_word[bit_index] = 1'b1;
        end
      end
      CELL_CF_INV: begin
        if (addr == fault[macro].aggressor && !old_word[bit_index] && new_word[bit_index]) begin
          store[copy][macro][fault[macro].addr][bit_index] =
              ~store[copy][macro][fault[macro].addr][bit_index];
        end
      end
      CELL_DECODER: begin
        if (addr == fault[macro].aggressor) begin
          store[copy][macro][fault[macro].addr] = new_word;
        end
      end
      default: begin
      end
    endcase
    store[copy][macro][addr] = new_word;
  endfunction

  always @(posedge clk) begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      read_valid_q[macro][1] <= read_valid_q[macro][0];
      read_data_q[macro][1] <= read_data_q[macro][0];
      read_valid_q[macro][0] <= mem_ce[macro] && !mem_we[macro];
      garbage_q[macro] <= {$urandom, $urandom, $urandom, $urandom, $urandom};
      if (mem_ce[macro]) begin
        if (int'(mem_addr[macro]) >= int'(MACRO_CFG[macro].depth)) begin
          $error("macro %0d: address %0d outside the macro", macro, mem_addr[macro]);
          errors++;
        end else if (mem_we[macro]) begin
          store_write(0, macro, mem_addr[macro], mem_wdata[macro], mem_mask[macro]);
        end else begin
          read_data_q[macro][0] <= store_read(0, macro, mem_addr[macro]);
        end
      end
    end
  end

  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_read
    localparam int unsigned STAGE = (MACRO_CFG[macro].read_latency == 2'd2) ? 1 : 0;

    assign mem_rdata[macro] = read_valid_q[macro][STAGE] ? read_data_q[macro][STAGE] :
        garbage_q[macro];
  end

  // owners: random traffic that holds while stalled, and a grant policy
  gnt_mode_e gnt_mode = GNT_NORMAL;
  int unsigned late_cycles = 0;
  int unsigned traffic_pct = 0;
  logic [DATA_W-1:0] shadow[NUM_MACROS][MAX_DEPTH];
  logic [NUM_MACROS-1:0] check_reads = '1;
  logic [NUM_MACROS-1:0] pending_q = '0;
  logic [NUM_MACROS-1:0][1:0] check_valid_q = '0;
  logic [NUM_MACROS-1:0][1:0][DATA_W-1:0] check_data_q;
  int unsigned req_age[NUM_MACROS];
  int unsigned performed_count = 0;

  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      case (gnt_mode)
        GNT_NORMAL: win_gnt[macro] = win_req[macro] && !pending_q[macro];
        GNT_EAGER: win_gnt[macro] = win_req[macro];
        GNT_LATE: win_gnt[macro] = win_req[macro] && (req_age[macro] >= late_cycles);
        GNT_DROP: win_gnt[macro] = win_req[macro] && (req_age[macro] == 0);
        GNT_ALWAYS: win_gnt[macro] = 1'b1;
        default: win_gnt[macro] = 1'b0;
      endcase
    end
  end

  assign func_ce = pending_q & {NUM_MACROS{hub_func_rst_n}};

  always @(posedge clk) begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      automatic int unsigned stage = (MACRO_CFG[macro].read_latency == 2'd2) ? 1 : 0;
      automatic logic performed = func_ce[macro] && !func_stall[macro];
      automatic logic [DATA_W-1:0] mask = width_mask(macro);

      req_age[macro] <= win_req[macro] ? req_age[macro] + 1 : 0;

      if (check_valid_q[macro][stage] && check_reads[macro] &&
          func_rdata[macro] !== check_data_q[macro][stage]) begin
        $error("macro %0d: functional read returned %h, expected %h", macro, func_rdata[macro],
               check_data_q[macro][stage]);
        errors++;
      end
      check_valid_q[macro][1] <= check_valid_q[macro][0];
      check_data_q[macro][1]  <= check_data_q[macro][0];
      check_valid_q[macro][0] <= performed && !func_we[macro];
      if (performed) begin
        performed_count++;
        if (func_we[macro]) begin
          shadow[macro][func_addr[macro]] =
              ((shadow[macro][func_addr[macro]] & ~func_mask[macro]) |
               (func_wdata[macro] & func_mask[macro])) & mask;
        end else begin
          check_data_q[macro][0] <= shadow[macro][func_addr[macro]];
        end
      end

      if (!hub_func_rst_n) begin
        pending_q[macro] <= 1'b0;
      end else if ((!pending_q[macro] || performed) && ($urandom_range(99) < traffic_pct)) begin
        pending_q[macro] <= 1'b1;
        func_we[macro] <= 1'($urandom);
        func_addr[macro] <= ADDR_W'($urandom_range(int'(MACRO_CFG[macro].depth) - 1));
        func_wdata[macro] <= {$urandom, $urandom, $urandom, $urandom, $urandom};
        func_mask[macro] <= $urandom_range(
            1
        ) ? '1 : {$urandom, $urandom, $urandom, $urandom, $urandom};
      end else if (performed) begin
        pending_q[macro] <= 1'b0;
      end
    end
  end

  // what the engine's flops have seen: cfg_seen[k] was sampled k + 1 edges ago
  gmb_online_cfg_t cfg_seen[4];
  logic [3:0] enable_seen = '0;
  logic [3:0] active_seen = '0;

  always @(posedge clk) begin
    for (int index = 3; index > 0; index--) cfg_seen[index] <= cfg_seen[index-1];
    cfg_seen[0] <= cfg;
    enable_seen <= {enable_seen[2:0], cfg.enable[CTRL]};
    active_seen <= {active_seen[2:0], active};
  end

  // the same two levels as the engine reports them to the scheduler, cleared by rst_n
  logic [1:0] enable_mirror;
  logic [1:0] active_mirror;

  always @(posedge clk or negedge hub_rst_n) begin
    if (!hub_rst_n) begin
      enable_mirror <= '0;
      active_mirror <= '0;
    end else begin
      enable_mirror <= {enable_mirror[0], cfg.enable[CTRL]};
      active_mirror <= {active_mirror[0], active};
    end
  end

  // expected windows
  int unsigned next_pos[NUM_MACROS];
  int prev_macro = -1;
  int unsigned completed = 0;
  int unsigned timeouts = 0;
  int unsigned restored = 0;
  int unsigned restored_inside = 0;
  int unsigned dropped = 0;
  int unsigned withdrawn = 0;
  int unsigned faults_seen = 0;
  int unsigned elem_seen[5];
  int unsigned offline_max = 0;
  bit check_order = 1'b1;

  logic [NUM_MACROS-1:0] req_prev = '0;
  // win_gnt as the engine and the collars see it, a cycle after the owner drives it
  logic [NUM_MACROS-1:0] gnt_prev = '0;
  logic win_active = 1'b0;
  int unsigned win_macro;
  int unsigned win_base;
  int unsigned win_count;
  int unsigned win_words;
  int unsigned win_timeout;
  logic run_cleared = 1'b0;
  logic granted = 1'b0;
  logic snapshot_due = 1'b0;
  logic restore_seen = 1'b0;
  int unsigned req_cycle;
  int unsigned grant_cycle;
  logic blocked_prev = 1'b0;
  int unsigned cause_age = 0;
  logic [ONLINE_COUNT_W-1:0] timeouts_prev = '0;

  function automatic int next_enabled(int prev, logic [MACRO_MAX-1:0] macro_en);
    for (int step = 1; step <= int'(NUM_MACROS); step++) begin
      int macro = (prev + step + int'(NUM_MACROS)) % int'(NUM_MACROS);
      if (MACRO_CFG[macro].ctrl == CTRL_IDX_W'(CTRL) && macro_en[macro]) begin
        return macro;
      end
    end
    return -1;
  endfunction

  // transparent March C- on the reference copy; returns the first element whose reads differ
  function automatic int reference_march(int unsigned macro, int unsigned base, int unsigned count);
    logic [DATA_W-1:0] saved[WINDOW_MAX];
    logic [DATA_W-1:0] mask = width_mask(macro);
    int first = -1;
    for (int unsigned index = 0; index < count; index++) begin
      saved[index] = store_read(1, macro, pos_addr(macro, base + index));
    end
    for (int elem = 0; elem < 5; elem++) begin
      logic down = (elem == 2) || (elem == 3);
      logic read_inv = (elem == 1) || (elem == 3);
      for (int unsigned step = 0; step < count; step++) begin
        int unsigned index = down ? count - 1 - step : step;
        int unsigned addr = pos_addr(macro, base + index);
        if (store_read(1, macro, addr) !== (saved[index] ^ (read_inv ? mask : '0))) begin
          if (first < 0) first = elem;
        end
        if (elem < 4) begin
          store_write(1, macro, addr, saved[index] ^ (read_inv ? '0 : mask), mask);
        end
      end
    end
    return first;
  endfunction

  function automatic int unsigned expected_offline(int unsigned macro, int unsigned count);
    int unsigned loop = 2 * LINK_STAGES + ((MACRO_CFG[macro].read_latency == 2'd2) ? 2 : 1);
    int unsigned start = (count + 1 > loop + 5) ? count + 1 : loop + 5;
    return start + 9 * count + loop + 3;
  endfunction

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  always @(negedge clk) begin
    automatic logic release_now = 1'b0;
    automatic logic enable_recent = cfg.enable[CTRL] || (|enable_mirror);
    automatic logic busy_expected = (win_req != '0) || (enable_recent && !(&active_mirror));
    cycle++;

    if (!hub_rst_n) begin
      completed = 0;
      timeouts  = 0;
    end

    if (!win_rst_n) begin
      if (win_active && granted) begin
        dropped++;
        for (int unsigned addr = 0; addr < MACRO_CFG[win_macro].depth; addr++) begin
          shadow[win_macro][addr] = store[0][win_macro][addr] & width_mask(win_macro);
        end
      end
      win_active = 1'b0;
      granted = 1'b0;
      snapshot_due = 1'b0;
      prev_macro = -1;
      for (int unsigned macro = 0; macro < NUM_MACROS; macro++) next_pos[macro] = 0;
    end else begin
      // a new request
      if (win_req != '0 && req_prev == '0) begin
        // the engine registered its settings two cycles before the request
        automatic gmb_online_cfg_t taken = cfg_seen[1];
        automatic int expected = next_enabled(prev_macro, taken.macro_en);
        win_macro = 0;
        for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
          if (win_req[macro]) win_macro = macro;
        end
        if (check_order && int'(win_macro) != expected) begin
          fail($sformatf("window for macro %0d, expected %0d", win_macro, expected));
        end
        if (!enable_seen[2] || !enable_seen[3] || active_seen[2] || active_seen[3]) begin
          fail("window requested while blocked");
        end
        if (run_cleared) fail("window requested after the run was cleared");
        prev_macro = int'(win_macro);
        win_base   = next_pos[win_macro];
        win_words  = (taken.words == 0) ? 1 : (taken.words > WINDOW_MAX) ? WINDOW_MAX : taken.words;
        win_count  = MACRO_CFG[win_macro].depth - win_base;
        if (win_count > win_words) win_count = win_words;
        win_timeout = (taken.timeout == 0) ? 1 : taken.timeout;
        next_pos[win_macro] = (win_base + win_count == MACRO_CFG[win_macro].depth) ? 0 :
            win_base + win_count;
        win_active = 1'b1;
        granted = 1'b0;
        restore_seen = 1'b0;
        req_cycle = cycle;
        if (status.macro != MACRO_IDX_W'(win_macro))
          fail("ONLINE_STATUS.MACRO is not the window's");
      end

      if (win_active && !granted && win_req[win_macro] && gnt_prev[win_macro]) begin
        granted = 1'b1;
        grant_cycle = cycle;
        snapshot_due = 1'b1;
      end else if (snapshot_due) begin
        snapshot_due = 1'b0;
        for (int unsigned addr = 0; addr < MACRO_CFG[win_macro].depth; addr++) begin
          store[1][win_macro][addr] = store[0][win_macro][addr];
        end
        if (!func_stall[win_macro]) fail("owner not stalled in the window");
      end

      if (status.restore) restore_seen = 1'b1;

      // the end of a request
      if (win_active && req_prev[win_macro] && !win_req[win_macro]) begin
        win_active = 1'b0;
        if (granted) begin
          automatic int unsigned offline = cycle - grant_cycle - 1;
          release_now = 1'b1;
          if (offline > offline_max) offline_max = offline;
          if (offline > 16 * win_words + 32 && !restore_seen) begin
            fail($sformatf("offline %0d cycles for W = %0d", offline, win_words));
          end
          if (restore_seen) begin
            restored++;
            if (win_base != 0) restored_inside++;
            if (fault_valid) fail("fault reported for a restored window");
            if (fault[win_macro].kind == CELL_NONE) begin
              for (int unsigned addr = 0; addr < MACRO_CFG[win_macro].depth; addr++) begin
                if (store[0][win_macro][addr] !== store[1][win_macro][addr]) begin
                  fail($sformatf("macro %0d word %0d not restored", win_macro, addr));
                  break;
                end
              end
            end
          end else begin
            automatic int elem = reference_march(win_macro, win_base, win_count);
            completed++;
            if (offline != expected_offline(win_macro, win_count)) begin
              fail($sformatf(
                   "offline %0d cycles, expected %0d",
                   offline,
                   expected_offline(
                       win_macro, win_count
                   )
                   ));
            end
            if (elem >= 0) begin
              if (!fault_valid) begin
                fail($sformatf(
                     "macro %0d: no fault for a window failing in element %0d", win_macro, elem));
              end else if (fault_rec.cause != CAUSE_ONLINE || fault_rec.macro != MACRO_IDX_W'(win_macro) ||
                           int'(fault_rec.elem) != elem || int'(fault_rec.where) != win_base) begin
                fail($sformatf(
                     "fault record %p, expected macro %0d element %0d where %0d",
                     fault_rec,
                     win_macro,
                     elem,
                     win_base
                     ));
              end else begin
                faults_seen++;
                elem_seen[elem]++;
              end
            end else if (fault_valid) begin
              fail($sformatf("fault on macro %0d without a failing read", win_macro));
            end
            for (int unsigned addr = 0; addr < MACRO_CFG[win_macro].depth; addr++) begin
              if (store[0][win_macro][addr] !== store[1][win_macro][addr]) begin
                fail($sformatf(
                     "macro %0d word %0d differs from the reference March", win_macro, addr));
                break;
              end
            end
          end
        end else if (!hub_rst_n) begin
          // the reset has just cleared ONLINE_COUNT, so a timeout in this cycle is not seen
          withdrawn++;
        end else if (status.timeouts != timeouts_prev) begin
          timeouts++;
          if (cycle - req_cycle != win_timeout) begin
            fail($sformatf("request held %0d cycles, timeout %0d", cycle - req_cycle, win_timeout));
          end
        end else begin
          withdrawn++;
          if (cause_age > 6) fail("request withdrawn without cause");
        end
      end
    end

    if (fault_valid && !release_now) fail("fault pulse outside a release");
    if (win_rst_n && hub_rst_n) begin
      if (status.windows != ONLINE_COUNT_W'(completed)) begin
        fail($sformatf("WINDOWS %0d, expected %0d", status.windows, completed));
      end
      if (status.timeouts != ONLINE_COUNT_W'(timeouts)) begin
        fail($sformatf("TIMEOUTS %0d, expected %0d", status.timeouts, timeouts));
      end
    end
    if (online_busy != busy_expected) fail("busy differs from the request, window and run seen");
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (test_mode[macro] && func_stall[macro] && win_req[macro] && granted && win_macro == macro) begin
        fail($sformatf("macro %0d in test mode with a window open", macro));
      end
    end
    if ((win_req & ~(1 << win_macro)) != '0) fail("request for a second macro");
    if (win_req[1]) fail("request for a macro of another controller");

    req_prev = win_req;
    gnt_prev = win_rst_n ? win_gnt : '0;
    blocked_prev = !cfg.enable[CTRL] || active;
    cause_age = (blocked_prev || !hub_rst_n || !hub_func_rst_n) ? 0 : cause_age + 1;
    timeouts_prev = status.timeouts;
  end

  // stimulus, all at the falling edge
  task automatic configure(logic enable, int unsigned words, int unsigned interval,
                           int unsigned timeout, logic [NUM_MACROS-1:0] macros);
    @(negedge clk);
    cfg_next = cfg;
    cfg_next.enable[CTRL] = enable;
    cfg_next.words = WINDOW_W'(words);
    cfg_next.interval = ONLINE_INTERVAL_W'(interval);
    cfg_next.timeout = ONLINE_TIMEOUT_W'(timeout);
    cfg_next.macro_en = '0;
    cfg_next.macro_en[NUM_MACROS-1:0] = macros;
    cfg_write = 1'b1;
    @(negedge clk);
    cfg_write = 1'b0;
  endtask

  task automatic set_enable(logic enable);
    @(negedge clk);
    cfg_next = cfg;
    cfg_next.enable[CTRL] = enable;
    cfg_write = 1'b1;
    @(negedge clk);
    cfg_write = 1'b0;
  endtask

  // clear ENABLE and wait until the engine has seen it and its last window has ended
  task automatic stop_engine();
    set_enable(1'b0);
    repeat (3) @(negedge clk);
    wait_idle();
  endtask

  task automatic wait_completed(int unsigned target);
    int unsigned start = cycle;
    while (completed < target) begin
      @(negedge clk);
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("%0d of %0d windows completed", completed, target));
        return;
      end
    end
  endtask

  task automatic wait_timeouts(int unsigned target);
    int unsigned start = cycle;
    while (timeouts < target) begin
      @(negedge clk);
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("%0d of %0d requests timed out", timeouts, target));
        return;
      end
    end
  endtask

  task automatic wait_idle();
    while (win_active) @(negedge clk);
  endtask

  task automatic wait_grant();
    int unsigned start = cycle;
    while (!(win_active && granted)) begin
      @(negedge clk);
      if (cycle - start > WATCHDOG) begin
        fail("no window granted");
        return;
      end
    end
  endtask

  task automatic resync(int unsigned macro);
    for (int unsigned addr = 0; addr < MAX_DEPTH; addr++) begin
      shadow[macro][addr] = store[0][macro][addr] & width_mask(macro);
    end
  endtask

  localparam logic [NUM_MACROS-1:0] CTRL_MACROS = 6'b111101;

  // windows of every size on every macro of the controller, with functional traffic
  task automatic test_basic();
    int unsigned sizes[3] = '{1, 16, 64};
    traffic_pct = 40;
    foreach (sizes[size]) begin
      gnt_mode = (size == 1) ? GNT_EAGER : GNT_NORMAL;
      configure(1'b1, sizes[size], $urandom_range(30), 256, CTRL_MACROS);
      wait_completed(completed + ((sizes[size] == 64) ? 20 : 40));
      stop_engine();
    end
  endtask

  // last windows shorter than W, and the wrap to position 0
  task automatic test_short();
    traffic_pct = 20;
    configure(1'b1, 64, 3, 256, 6'b000100);
    wait_completed(completed + 9);
    stop_engine();
    configure(1'b1, 48, 0, 256, 6'b110000);
    wait_completed(completed + 30);
    stop_engine();
    configure(1'b1, 60, 0, 256, 6'b000001);
    wait_completed(completed + 3);
    stop_engine();
  endtask

  // one fault of each kind in the next window of a macro
  task automatic test_faults();
    tb_fault_e kinds[6] = '{
        CELL_SA0,
        CELL_SA1,
        CELL_TF_UP,
        CELL_TF_DOWN,
        CELL_CF_INV,
        CELL_DECODER
    };
    int unsigned macros[5] = '{0, 2, 3, 4, 5};
    traffic_pct = 30;
    for (int unsigned round = 0; round < 4; round++) begin
      foreach (kinds[kind]) begin
        foreach (macros[slot]) begin
          int unsigned macro = macros[slot];
          int unsigned words = (round == 0) ? 1 : (round == 1) ? 16 : 64;
          int unsigned base = next_pos[macro];
          int unsigned count = MACRO_CFG[macro].depth - base;
          int unsigned victim;
          int unsigned aggressor;
          if (round == 3) words = 1 + $urandom_range(63);
          if (count > words) count = words;
          victim = $urandom_range(count - 1);
          aggressor = $urandom_range(count - 1);
          fault[macro].kind = kinds[kind];
          fault[macro].addr = pos_addr(macro, base + victim);
          fault[macro].bit_index = $urandom_range(int'(MACRO_CFG[macro].width) - 1);
          fault[macro].aggressor = pos_addr(macro, base + aggressor);
          if ((kinds[kind] == CELL_CF_INV || kinds[kind] == CELL_DECODER) && victim == aggressor) begin
            fault[macro].kind = CELL_SA1;
          end
          check_reads[macro] = 1'b0;
          configure(1'b1, words, 2, 256, NUM_MACROS'(1) << macro);
          wait_completed(completed + 1);
          stop_engine();
          fault[macro].kind = CELL_NONE;
          repeat (4) @(negedge clk);
          resync(macro);
          // reads taken before the resync still return the old shadow
          repeat (3) @(negedge clk);
          check_reads[macro] = 1'b1;
        end
      end
    end
    if (faults_seen < 60) fail($sformatf("only %0d faults reported", faults_seen));
    $display("faults by element: %0d %0d %0d %0d %0d", elem_seen[0], elem_seen[1], elem_seen[2],
             elem_seen[3], elem_seen[4]);
  endtask

  // every word of every macro as its owner last wrote it
  task automatic check_contents(string when);
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      for (int unsigned addr = 0; addr < MACRO_CFG[macro].depth; addr++) begin
        if ((store[0][macro][addr] & width_mask(macro)) !== shadow[macro][addr]) begin
          fail($sformatf("%s: macro %0d word %0d differs from the owner's", when, macro, addr));
          break;
        end
      end
    end
  endtask

  // rst_n alone, func_rst_n alone and both, at every point of a window. One or two windows
  // of the macro complete first, so that the window cut by the reset starts past position 0.
  // Every sixth round cuts a request that waits for its grant instead.
  task automatic test_resets();
    int unsigned macros[5] = '{0, 2, 3, 4, 5};
    traffic_pct = 30;
    for (int unsigned round = 0; round < 72; round++) begin
      logic waiting = (round % 6 == 5);
      int unsigned words = (round % 3 == 0) ? 1 : (round % 3 == 1) ? 16 : 64;
      int unsigned mode = waiting ? (round / 6) % 4 : round % 4;
      int unsigned hold = 1 + $urandom_range(12);
      int unsigned macro = macros[$urandom_range(4)];
      int unsigned delay;
      configure(1'b1, words, $urandom_range(10), 256, NUM_MACROS'(1) << macro);
      wait_completed(completed + 1 + $urandom_range(1));
      if (waiting) begin
        gnt_mode = GNT_NEVER;
        while (!(win_active && !granted)) @(negedge clk);
        delay = $urandom_range(6);
      end else begin
        wait_grant();
        delay = $urandom_range(expected_offline(win_macro, win_count) + 4);
      end
      repeat (delay) @(negedge clk);
      if ($test$plusargs("verbose")) begin
        $display("[%0d] reset mode %0d macro %0d base %0d count %0d delay %0d hold %0d%s", cycle,
                 mode, win_macro, win_base, win_count, delay, hold,
                 waiting ? " before the grant" : "");
      end
      if (mode == 0 || mode == 3) rst_n = 1'b0;
      if (mode == 1 || mode == 3) func_rst_n = 1'b0;
      if (mode == 2) begin
        rst_n = 1'b0;
        repeat ($urandom_range(8)) @(negedge clk);
        func_rst_n = 1'b0;
      end
      repeat (hold) @(negedge clk);
      rst_n = 1'b1;
      func_rst_n = 1'b1;
      gnt_mode = GNT_NORMAL;
      repeat (4) @(negedge clk);
      wait_idle();
      stop_engine();
      repeat (2) @(negedge clk);
      check_contents($sformatf("reset mode %0d, round %0d", mode, round));
    end
    if (restored < 20) fail($sformatf("only %0d windows restored", restored));
    if (restored_inside < 10)
      fail($sformatf("only %0d windows restored past position 0", restored_inside));
    if (dropped < 5) fail($sformatf("only %0d windows dropped", dropped));
    if (withdrawn < 5) fail($sformatf("only %0d requests withdrawn", withdrawn));
  endtask

  // grant never, late, dropped and always high
  task automatic test_grant();
    int unsigned done;
    traffic_pct = 30;
    gnt_mode = GNT_NEVER;
    configure(1'b1, 16, 5, 20, CTRL_MACROS);
    while (timeouts < 6) @(negedge clk);
    configure(1'b1, 16, 5, 0, CTRL_MACROS);
    while (timeouts < 9) @(negedge clk);
    stop_engine();
    gnt_mode = GNT_LATE;
    late_cycles = 30;
    configure(1'b1, 16, 5, 40, CTRL_MACROS);
    wait_completed(completed + 5);
    configure(1'b1, 16, 5, 30, CTRL_MACROS);
    while (timeouts < 12) @(negedge clk);
    stop_engine();
    gnt_mode = GNT_DROP;
    configure(1'b1, 16, 5, 40, CTRL_MACROS);
    wait_completed(completed + 6);
    stop_engine();
    gnt_mode = GNT_ALWAYS;
    configure(1'b1, 64, 0, 40, CTRL_MACROS);
    wait_completed(completed + 6);
    stop_engine();
    // The engine acts on a grant a cycle after it is driven: a grant first high in the last
    // cycle of a request comes too late, one a cycle earlier opens the window in that last
    // cycle, and with requests of one cycle only a grant already high before them counts.
    done = completed;
    gnt_mode = GNT_LATE;
    late_cycles = 29;
    configure(1'b1, 16, 5, 30, CTRL_MACROS);
    wait_timeouts(timeouts + 4);
    stop_engine();
    late_cycles = 28;
    configure(1'b1, 16, 5, 30, CTRL_MACROS);
    wait_completed(completed + 4);
    stop_engine();
    gnt_mode = GNT_EAGER;
    configure(1'b1, 16, 5, 1, CTRL_MACROS);
    wait_timeouts(timeouts + 4);
    stop_engine();
    if (completed != done + 4)
      fail($sformatf("%0d windows opened by late grants", completed - done - 4));
    gnt_mode = GNT_ALWAYS;
    configure(1'b1, 16, 5, 1, CTRL_MACROS);
    wait_completed(completed + 4);
    stop_engine();
    gnt_mode = GNT_NORMAL;
  endtask

  // runs: no request while active, a request withdrawn, a run cleared during a window
  task automatic test_run();
    traffic_pct = 30;
    gnt_mode = GNT_LATE;
    late_cycles = 10;
    configure(1'b1, 16, 0, 256, CTRL_MACROS);
    for (int unsigned round = 0; round < 20; round++) begin
      while (!(win_active && !granted)) @(negedge clk);
      repeat ($urandom_range(12)) @(negedge clk);
      active = 1'b1;
      repeat (40 + $urandom_range(40)) @(negedge clk);
      wait_idle();
      active = 1'b0;
    end
    if (withdrawn < 5) fail($sformatf("only %0d requests withdrawn", withdrawn));
    gnt_mode = GNT_NORMAL;
    for (int unsigned round = 0; round < 10; round++) begin
      int unsigned macro;
      wait_grant();
      macro = win_macro;
      repeat ($urandom_range(20)) @(negedge clk);
      run_clear[macro] = 1'b1;
      active = 1'b1;
      @(negedge clk);
      run_clear[macro] = 1'b0;
      while (win_active) begin
        if (!func_stall[macro]) fail("stall fell between the window and test mode");
        @(negedge clk);
      end
      @(negedge clk);
      if (!test_mode[macro] || !func_stall[macro]) fail("run cleared in a window not in test mode");
      set_enable(1'b0);
      run_abort[macro] = 1'b1;
      @(negedge clk);
      run_abort[macro] = 1'b0;
      repeat (2) @(negedge clk);
      active = 1'b0;
      wait_idle();
      set_enable(1'b1);
    end
    stop_engine();
  endtask

  // ENABLE cleared during a request and during an open window
  task automatic test_enable();
    int unsigned done;
    traffic_pct = 30;
    gnt_mode = GNT_LATE;
    late_cycles = 20;
    for (int unsigned round = 0; round < 10; round++) begin
      configure(1'b1, 16, 0, 256, CTRL_MACROS);
      while (!(win_active && !granted)) @(negedge clk);
      stop_engine();
      configure(1'b1, 16, 0, 256, CTRL_MACROS);
      wait_grant();
      done = completed;
      stop_engine();
      if (completed != done + 1) fail("window not finished after ENABLE was cleared");
    end
    gnt_mode = GNT_NORMAL;
  endtask

  // START as the scheduler takes it: held while the engine reports busy, then the run
  // clear crosses the link and the selected macros enter test mode
  int unsigned holds_plain = 0;
  int unsigned holds_granted = 0;

  task automatic start_run(logic [NUM_MACROS-1:0] macros, int unsigned length);
    int unsigned start = cycle;
    int unsigned hold_end = cycle;
    logic enabled = cfg.enable[CTRL] || (|enable_mirror);
    logic quiet = (win_req == '0);
    logic opened = 1'b0;
    logic busy_now = online_busy;

    // RUN_STATUS.ACTIVE reads 1 from the cycle after the START
    @(negedge clk);
    active = 1'b1;
    while (busy_now) begin
      busy_now = online_busy;
      if (win_req != '0) quiet = 1'b0;
      if (win_active && granted) opened = 1'b1;
      hold_end = cycle;
      if (busy_now) @(negedge clk);
    end
    if (enabled && quiet) begin
      holds_plain++;
      if (hold_end - start != 3) begin
        fail($sformatf("START held %0d cycles, expected 3", hold_end - start));
      end
    end
    if (opened) holds_granted++;
    run_cleared = 1'b1;

    // the run clear leaves the scheduler in the cycle after the hold and crosses the link
    repeat (hold_end + 1 + LINK_STAGES - cycle) @(negedge clk);
    run_clear = macros;
    @(negedge clk);
    run_clear = '0;
    repeat (length) @(negedge clk);
    run_abort = macros;
    @(negedge clk);
    run_abort = '0;
    active = 1'b0;
    run_cleared = 1'b0;
  endtask

  task automatic test_start();
    traffic_pct = 30;
    for (int unsigned round = 0; round < 80; round++) begin
      int unsigned interval = (round % 2 == 0) ? $urandom_range(4) : $urandom_range(20, 60);
      gnt_mode = (round % 3 == 0) ? GNT_EAGER : GNT_LATE;
      late_cycles = $urandom_range(6);
      configure(1'b1, (round % 2 == 0) ? 4 : 16, interval, 256, CTRL_MACROS);
      if (round % 2 == 0) begin
        // START in the cycles after a request's rise
        while (win_req == '0) @(negedge clk);
        repeat ($urandom_range(4)) @(negedge clk);
      end else begin
        repeat ($urandom_range(60)) @(negedge clk);
      end
      start_run(CTRL_MACROS & NUM_MACROS'($urandom), 5 + $urandom_range(40));
      stop_engine();
      repeat ($urandom_range(3)) @(negedge clk);
    end
    gnt_mode = GNT_NORMAL;
    $display("holds without a request %0d, with a window granted in the hold %0d", holds_plain,
             holds_granted);
    if (holds_plain < 5 || holds_granted < 3) fail("too few holds of each kind");
  endtask

  // rst_n alone while the settings are rewritten every cycle and a request waits
  task automatic test_settings();
    traffic_pct = 30;
    for (int unsigned round = 0; round < 60; round++) begin
      int unsigned writes = 4 + $urandom_range(30);
      int unsigned reset_at = $urandom_range(writes);
      int unsigned hold = 1 + $urandom_range(8);
      gnt_mode = (round % 4 == 0) ? GNT_NEVER : GNT_LATE;
      late_cycles = 2 + $urandom_range(10);
      configure(1'b1, 1 + $urandom_range(63), $urandom_range(2), 1 + $urandom_range(20),
                CTRL_MACROS);
      while (!(win_active && !granted)) @(negedge clk);
      repeat ($urandom_range(3)) @(negedge clk);
      for (int unsigned step = 0; step < writes; step++) begin
        cfg_next = cfg;
        cfg_next.words = WINDOW_W'($urandom_range(70));
        cfg_next.interval = ONLINE_INTERVAL_W'($urandom_range(3));
        cfg_next.timeout = ONLINE_TIMEOUT_W'($urandom_range(30));
        cfg_next.macro_en = '0;
        cfg_next.macro_en[NUM_MACROS-1:0] = CTRL_MACROS & NUM_MACROS'($urandom);
        cfg_write = 1'b1;
        if (step == reset_at) rst_n = 1'b0;
        if (step == reset_at + hold) rst_n = 1'b1;
        @(negedge clk);
      end
      cfg_write = 1'b0;
      rst_n = 1'b1;
      repeat (4) @(negedge clk);
      wait_idle();
      stop_engine();
    end
    gnt_mode = GNT_NORMAL;
  endtask

  // offline time of one window of each size on each macro
  task automatic test_offline();
    int unsigned sizes [3] = '{1, 16, 64};
    int unsigned macros[5] = '{0, 2, 3, 4, 5};
    traffic_pct = 50;
    foreach (sizes[size]) begin
      foreach (macros[slot]) begin
        offline_max = 0;
        configure(1'b1, sizes[size], 0, 256, NUM_MACROS'(1) << macros[slot]);
        wait_completed(completed + 2);
        stop_engine();
        $display("offline W %0d macro %0d RL %0d L %0d: %0d cycles (limit %0d)", sizes[size],
                 macros[slot], MACRO_CFG[macros[slot]].read_latency, LINK_STAGES, offline_max,
                 16 * sizes[size] + 32);
      end
    end
  endtask

  initial begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      fault[macro] = '{kind: CELL_NONE, addr: 0, bit_index: 0, aggressor: 0};
      next_pos[macro] = 0;
      for (int unsigned addr = 0; addr < MAX_DEPTH; addr++) begin
        store[0][macro][addr] = {$urandom, $urandom, $urandom, $urandom, $urandom} &
            width_mask(macro);
        shadow[macro][addr] = store[0][macro][addr];
      end
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    cfg_next = CFG_RESET;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    func_rst_n = 1'b1;
    repeat (5) @(negedge clk);

    case (test_name)
      "basic": test_basic();
      "short": test_short();
      "faults": test_faults();
      "resets": test_resets();
      "grant": test_grant();
      "run": test_run();
      "enable": test_enable();
      "offline": test_offline();
      "start": test_start();
      "settings": test_settings();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    traffic_pct = 0;
    repeat (20) @(negedge clk);
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      for (int unsigned addr = 0; addr < MACRO_CFG[macro].depth; addr++) begin
        if ((store[0][macro][addr] & width_mask(macro)) !== shadow[macro][addr]) begin
          fail($sformatf("macro %0d word %0d changed by the online test", macro, addr));
          break;
        end
      end
    end
    $display(
        "test %s link %0d: %0d windows, %0d timeouts, %0d withdrawn, %0d restored (%0d past position 0), %0d dropped, %0d faults, %0d functional accesses",
        test_name, LINK_STAGES, completed, timeouts, withdrawn, restored, restored_inside, dropped,
        faults_seen, performed_count);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
