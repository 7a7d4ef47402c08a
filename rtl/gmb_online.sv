module gmb_online
  import gmb_pkg::*;
  import gmb_online_pkg::*;
#(
    parameter int unsigned CTRL_INDEX = 0,
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic func_rst_n,
    input logic win_rst_n,

    input gmb_online_cfg_t access_online_cfg,
    input logic [NUM_MACROS-1:0] hub_online_held,
    input logic sched_online_active,
    output logic online_sched_busy,

    // only the bits of this controller's macros are read
    /* verilator lint_off UNUSEDSIGNAL */
    output logic [NUM_MACROS-1:0] online_win_req,
    input logic [NUM_MACROS-1:0] win_gnt,
    output gmb_win_down_t online_hub_win,
    output logic [MACRO_IDX_W-1:0] online_hub_win_macro,
    input gmb_win_up_t [NUM_MACROS-1:0] wrap_online_win,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic online_fault_valid,
    output gmb_fault_rec_t online_fault_rec,
    output gmb_online_status_t online_access_status
);

  // the controller's macros in index order, slot s holding the s-th
  function automatic int unsigned slot_count();
    int unsigned count = 0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (int'(MACRO_CFG[macro].ctrl) == CTRL_INDEX) begin
        count++;
      end
    end
    return count;
  endfunction

  localparam int unsigned SLOTS_USED = slot_count();
  localparam int unsigned SLOTS = (SLOTS_USED == 0) ? 2 : SLOTS_USED;  // slot index in range
  localparam int unsigned SLOT_W = clog2_min1(SLOTS);
  localparam int unsigned SLOT_SPAN = 2 ** SLOT_W;

  // Entries past the last slot are zero, so that a read at any slot index is defined in the
  // netlist as in simulation.
  typedef int unsigned slot_macro_t[SLOT_SPAN];
  typedef gmb_macro_cfg_t [SLOTS-1:0] slot_cfg_t;

  function automatic slot_macro_t slot_macros();
    slot_macro_t macros;
    int unsigned slot = 0;
    for (int unsigned index = 0; index < SLOT_SPAN; index++) begin
      macros[index] = 0;
    end
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (int'(MACRO_CFG[macro].ctrl) == CTRL_INDEX) begin
        macros[slot] = macro;
        slot++;
      end
    end
    return macros;
  endfunction

  localparam slot_macro_t SLOT_MACRO = slot_macros();

  function automatic slot_cfg_t slot_cfgs();
    slot_cfg_t cfgs = '0;
    for (int slot = 0; slot < int'(SLOTS_USED); slot++) begin
      cfgs[slot] = MACRO_CFG[SLOT_MACRO[slot]];
    end
    return cfgs;
  endfunction

  localparam slot_cfg_t SLOT_CFG = slot_cfgs();

  function automatic int unsigned buffer_width();
    int unsigned width = 1;
    for (int slot = 0; slot < int'(SLOTS_USED); slot++) begin
      if (int'(SLOT_CFG[slot].width) > width) begin
        width = int'(SLOT_CFG[slot].width);
      end
    end
    return width;
  endfunction

  localparam int unsigned BUF_W = buffer_width();

  typedef enum logic [2:0] {
    WIN_IDLE    = 3'd0,
    WIN_SIZE    = 3'd1,
    WIN_REQ     = 3'd2,
    WIN_RUN     = 3'd3,
    WIN_DRAIN   = 3'd4,
    WIN_RESTORE = 3'd5,
    WIN_CLOSE   = 3'd6
  } win_state_e;

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned LIVE_W = $clog2(SYNC_STAGES + 1);

  // Either reset alone sends an open window into its write-back. The levels are sampled
  // through flops that the resets clear, then synchronized to the window state.
  logic rst_live_q;
  logic func_live_q;
  logic rst_live_sync;
  logic func_live_sync;
  logic reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_live_q <= 1'b0;
    end else begin
      rst_live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge func_rst_n) begin
    if (!func_rst_n) begin
      func_live_q <= 1'b0;
    end else begin
      func_live_q <= 1'b1;
    end
  end

  gmb_sync u_rst_live_sync (
      .clk(clk),
      .rst_n(win_rst_n),
      .sync_in(rst_live_q),
      .sync_out(rst_live_sync)
  );

  gmb_sync u_func_live_sync (
      .clk(clk),
      .rst_n(win_rst_n),
      .sync_in(func_live_q),
      .sync_out(func_live_sync)
  );

  assign reset_seen = !rst_live_sync || !func_live_sync;

  // Settings are registered only once rst_n has been live for the synchronizer depth, so
  // that none is taken while a reset of the registers may still be on its way.
  logic [LIVE_W-1:0] live_count_q;
  logic live_ok;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      live_count_q <= '0;
    end else if (!rst_live_sync) begin
      live_count_q <= '0;
    end else if (!live_ok) begin
      live_count_q <= live_count_q + LIVE_W'(1);
    end
  end

  assign live_ok = live_count_q == LIVE_W'(SYNC_STAGES);

  // ENABLE and the run level, which change with rst_n asynchronously to the window state
  logic enable_sync;
  logic active_sync;
  logic blocked;

  gmb_sync #(
      .STAGES(SYNC_STAGES)
  ) u_enable_sync (
      .clk(clk),
      .rst_n(win_rst_n),
      .sync_in(access_online_cfg.enable[CTRL_INDEX]),
      .sync_out(enable_sync)
  );

  gmb_sync #(
      .STAGES(SYNC_STAGES)
  ) u_active_sync (
      .clk(clk),
      .rst_n(win_rst_n),
      .sync_in(sched_online_active),
      .sync_out(active_sync)
  );

  assign blocked = !enable_sync || active_sync || reset_seen;

  // Copies of the synchronizer stages on the register side. The scheduler holds a START
  // until they show that the engine has seen the run, so no request can rise after it.
  logic [SYNC_STAGES-1:0] enable_hist_q;
  logic [SYNC_STAGES-1:0] active_hist_q;
  logic enable_recent;
  logic run_unseen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_hist_q <= '0;
      active_hist_q <= '0;
    end else begin
      enable_hist_q <= {enable_hist_q[SYNC_STAGES-2:0], access_online_cfg.enable[CTRL_INDEX]};
      active_hist_q <= {active_hist_q[SYNC_STAGES-2:0], sched_online_active};
    end
  end

  assign enable_recent = access_online_cfg.enable[CTRL_INDEX] || (|enable_hist_q);
  assign run_unseen = enable_recent && !(&active_hist_q);

  // settings as registered for the window
  typedef struct packed {
    logic [WINDOW_W-1:0] words;
    logic [ONLINE_INTERVAL_W-1:0] interval;
    logic [ONLINE_TIMEOUT_W-1:0] timeout;
    logic [SLOTS-1:0] slot_en;
  } settings_t;

  settings_t settings_q;
  logic [SLOTS-1:0] slot_free;
  logic [SLOTS-1:0] slot_gnt_q;
  logic [WINDOW_W-1:0] words_set;

  always_comb begin
    slot_free = '0;
    for (int slot = 0; slot < int'(SLOTS_USED); slot++) begin
      // a macro without its repair or held for its power-up test gets no window
      slot_free[slot] = access_online_cfg.macro_en[SLOT_MACRO[slot]] &&
          !hub_online_held[SLOT_MACRO[slot]];
    end
  end

  // win_gnt is registered where it enters, with no logic before the flop, so the engine
  // acts on the grant a cycle after the owner drives it, as the collar does
  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      slot_gnt_q <= '0;
    end else begin
      for (int slot = 0; slot < int'(SLOTS_USED); slot++) begin
        slot_gnt_q[slot] <= win_gnt[SLOT_MACRO[slot]];
      end
    end
  end

  assign words_set = (settings_q.words == '0) ? WINDOW_W'(1) :
      (settings_q.words > WINDOW_W'(WINDOW_MAX)) ? WINDOW_W'(WINDOW_MAX) : settings_q.words;

  // window state
  win_state_e state_q;
  logic enable_seen_q;
  logic [SLOT_W-1:0] slot_q;
  logic [MACRO_IDX_W-1:0] macro_q;
  logic [WIN_POS_W-1:0] base_q;
  logic [WINDOW_W-1:0] count_q;
  logic [ONLINE_TIMEOUT_W-1:0] timeout_last_q;
  logic [ONLINE_TIMEOUT_W-1:0] req_age_q;
  logic [SLOTS-1:0] req_slot_q;
  logic [ONLINE_INTERVAL_W-1:0] interval_q;
  logic [2:0] close_q;
  logic [SLOTS-1:0][WIN_POS_W-1:0] next_pos_q;
  logic [SLOT_W-1:0] prev_slot_q;

  logic window_open;
  logic grant;
  logic timed_out;
  logic release_done;
  logic release_restored;
  logic interval_load;
  logic take;
  logic seq_start;
  logic seq_stop;
  logic seq_ctrl_march_done;
  logic seq_ctrl_restore_done;
  logic sig_ctrl_done;
  logic sig_ctrl_mismatch;
  logic [ELEM_IDX_W-1:0] sig_ctrl_elem;

  // Next enabled slot after the previous window's, in index order. It is chosen from the
  // free slots as they are taken, a cycle ahead of the window's size.
  logic [SLOTS-1:0] slot_en;
  logic [SLOTS-1:0] slot_after;
  logic [SLOT_W-1:0] cand_slot_q;
  logic [SLOT_W-1:0] cand_slot_next;
  logic [SLOT_W-1:0] cand_after;
  logic [SLOT_W-1:0] cand_first;

  assign slot_en = settings_q.slot_en;

  always_comb begin
    cand_after = '0;
    cand_first = '0;
    for (int slot = int'(SLOTS) - 1; slot >= 0; slot--) begin
      slot_after[slot] = slot_free[slot] && (SLOT_W'(slot) > prev_slot_q);
      if (slot_after[slot]) begin
        cand_after = SLOT_W'(slot);
      end
      if (slot_free[slot]) begin
        cand_first = SLOT_W'(slot);
      end
    end
    cand_slot_next = (|slot_after) ? cand_after : cand_first;
  end

  // the window's size: the last window of a macro ends at its last word
  logic [WIN_POS_W-1:0] cand_pos;
  logic [WIN_POS_W-1:0] remain;
  logic last_window;
  logic [WINDOW_W-1:0] count_d;
  logic [WIN_POS_W-1:0] next_pos_d;

  always_comb begin
    cand_pos = next_pos_q[0];
    remain   = WIN_POS_W'(SLOT_CFG[0].depth);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (cand_slot_q == SLOT_W'(slot)) begin
        cand_pos = next_pos_q[slot];
        remain   = WIN_POS_W'(SLOT_CFG[slot].depth);
      end
    end
    remain = remain - cand_pos;
  end

  assign last_window = remain <= WIN_POS_W'(words_set);
  assign count_d = last_window ? WINDOW_W'(remain) : words_set;
  assign next_pos_d = last_window ? '0 : cand_pos + WIN_POS_W'(words_set);

  // state machine
  assign window_open = (state_q == WIN_RUN) || (state_q == WIN_DRAIN) ||
      (state_q == WIN_RESTORE) || (state_q == WIN_CLOSE);
  assign interval_load = (state_q == WIN_IDLE) && enable_sync && !enable_seen_q && live_ok;
  assign take = (state_q == WIN_IDLE) && enable_seen_q && (interval_q == '0) && !blocked && live_ok;
  assign grant = (state_q == WIN_REQ) && (|(req_slot_q & slot_gnt_q));
  assign timed_out = (state_q == WIN_REQ) && !grant && !blocked && (req_age_q == timeout_last_q);
  assign seq_start = grant;
  assign seq_stop = ((state_q == WIN_RUN) || (state_q == WIN_DRAIN)) && reset_seen;
  assign release_done = (state_q == WIN_DRAIN) && !reset_seen && sig_ctrl_done;
  assign release_restored = (state_q == WIN_CLOSE) && (close_q == '0);

  // the first interval after ENABLE is seen takes the register's value
  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      enable_seen_q <= 1'b0;
    end else if (!enable_sync) begin
      enable_seen_q <= 1'b0;
    end else if (interval_load) begin
      enable_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      state_q <= WIN_IDLE;
      settings_q <= '0;
      slot_q <= '0;
      macro_q <= '0;
      base_q <= '0;
      count_q <= '0;
      timeout_last_q <= '0;
      req_age_q <= '0;
      req_slot_q <= '0;
      interval_q <= '0;
      close_q <= '0;
      next_pos_q <= '0;
      prev_slot_q <= SLOT_W'(SLOTS - 1);
      cand_slot_q <= '0;
    end else begin
      case (state_q)
        WIN_IDLE: begin
          if (interval_load) begin
            interval_q <= access_online_cfg.interval;
          end else if (enable_seen_q && (interval_q != '0)) begin
            interval_q <= interval_q - ONLINE_INTERVAL_W'(1);
          end
          if (take) begin
            state_q <= WIN_SIZE;
            settings_q.words <= access_online_cfg.words;
            settings_q.interval <= access_online_cfg.interval;
            settings_q.timeout <= access_online_cfg.timeout;
            settings_q.slot_en <= slot_free;
            cand_slot_q <= cand_slot_next;
          end
        end
        WIN_SIZE: begin
          if (blocked || !(|slot_en)) begin
            state_q <= WIN_IDLE;
          end else begin
            state_q <= WIN_REQ;
            slot_q <= cand_slot_q;
            macro_q <= MACRO_IDX_W'(SLOT_MACRO[cand_slot_q]);
            base_q <= cand_pos;
            count_q <= count_d;
            timeout_last_q <= (settings_q.timeout == '0) ? '0 :
                settings_q.timeout - ONLINE_TIMEOUT_W'(1);
            next_pos_q[cand_slot_q] <= next_pos_d;
            prev_slot_q <= cand_slot_q;
            req_age_q <= '0;
            req_slot_q[cand_slot_q] <= 1'b1;
          end
        end
        WIN_REQ: begin
          if (grant) begin
            state_q <= WIN_RUN;
          end else if (blocked || timed_out) begin
            state_q <= WIN_IDLE;
            req_slot_q <= '0;
            interval_q <= settings_q.interval;
          end else begin
            req_age_q <= req_age_q + ONLINE_TIMEOUT_W'(1);
          end
        end
        WIN_RUN: begin
          if (seq_stop) begin
            state_q <= WIN_RESTORE;
          end else if (seq_ctrl_march_done) begin
            state_q <= WIN_DRAIN;
          end
        end
        WIN_DRAIN: begin
          if (seq_stop) begin
            state_q <= WIN_RESTORE;
          end else if (release_done) begin
            state_q <= WIN_IDLE;
            req_slot_q <= '0;
            interval_q <= settings_q.interval;
          end
        end
        WIN_RESTORE: begin
          if (seq_ctrl_restore_done) begin
            state_q <= WIN_CLOSE;
            close_q <= 3'(LINK_STAGES);
          end
        end
        WIN_CLOSE: begin
          if (release_restored) begin
            state_q <= WIN_IDLE;
            req_slot_q <= '0;
            interval_q <= settings_q.interval;
          end else begin
            close_q <= close_q - 3'd1;
          end
        end
        default: begin
          state_q <= WIN_IDLE;
          req_slot_q <= '0;
        end
      endcase
    end
  end

  always_comb begin
    online_win_req = '0;
    for (int slot = 0; slot < int'(SLOTS_USED); slot++) begin
      online_win_req[SLOT_MACRO[slot]] = req_slot_q[slot];
    end
  end

  // a START waits while a window is requested or open, or the engine has not seen the run
  assign online_sched_busy = window_open || (state_q == WIN_REQ) || run_unseen;
  assign online_hub_win_macro = macro_q;

  // window buffer
  logic seq_buf_read_en;
  logic [BUF_ADDR_W-1:0] seq_buf_read_addr;
  logic [BUF_W-1:0] buf_seq_read_data;
  logic sig_buf_write_en;
  logic [BUF_ADDR_W-1:0] sig_buf_write_addr;
  logic [BUF_W-1:0] sig_buf_write_data;

  gmb_ram_2p #(
      .WIDTH(BUF_W),
      .DEPTH(WINDOW_MAX)
  ) u_buffer (
      .clk(clk),
      .write_en(sig_buf_write_en),
      .write_addr(sig_buf_write_addr),
      .write_data(sig_buf_write_data),
      .read_en(seq_buf_read_en),
      .read_addr(seq_buf_read_addr),
      .read_data(buf_seq_read_data)
  );

  // operations and signatures
  logic [WINDOW_W-1:0] sig_seq_filled;
  online_tag_t seq_sig_tag;
  online_tag_t seq_sig_issue;
  logic [BUF_W-1:0] seq_sig_expect;
  logic [SLOTS-1:0][DATA_W-1:0] wrap_sig_rdata;

  gmb_online_seq #(
      .SLOTS(SLOTS),
      .SLOT_CFG(SLOT_CFG),
      .BUF_W(BUF_W)
  ) u_seq (
      .clk(clk),
      .win_rst_n(win_rst_n),
      .ctrl_seq_start(seq_start),
      .ctrl_seq_stop(seq_stop),
      .ctrl_seq_drive((state_q == WIN_RUN) || (state_q == WIN_RESTORE)),
      .ctrl_seq_slot(slot_q),
      .ctrl_seq_base(base_q),
      .ctrl_seq_count(count_q),
      .seq_ctrl_march_done(seq_ctrl_march_done),
      .seq_ctrl_restore_done(seq_ctrl_restore_done),
      .sig_seq_filled(sig_seq_filled),
      .seq_buf_read_en(seq_buf_read_en),
      .seq_buf_read_addr(seq_buf_read_addr),
      .buf_seq_read_data(buf_seq_read_data),
      .seq_hub_win(online_hub_win),
      .seq_sig_tag(seq_sig_tag),
      .seq_sig_issue(seq_sig_issue),
      .seq_sig_expect(seq_sig_expect)
  );

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      wrap_sig_rdata[slot] = wrap_online_win[SLOT_MACRO[slot]].rdata;
    end
  end

  gmb_online_sig #(
      .SLOTS(SLOTS),
      .SLOT_CFG(SLOT_CFG),
      .BUF_W(BUF_W),
      .LINK_STAGES(LINK_STAGES)
  ) u_sig (
      .clk(clk),
      .win_rst_n(win_rst_n),
      .ctrl_sig_start(seq_start),
      .ctrl_sig_restore((state_q == WIN_RESTORE) || (state_q == WIN_CLOSE)),
      .ctrl_sig_slot(slot_q),
      .seq_sig_tag(seq_sig_tag),
      .seq_sig_issue(seq_sig_issue),
      .seq_sig_expect(seq_sig_expect),
      .wrap_sig_rdata(wrap_sig_rdata),
      .sig_buf_write_en(sig_buf_write_en),
      .sig_buf_write_addr(sig_buf_write_addr),
      .sig_buf_write_data(sig_buf_write_data),
      .sig_seq_filled(sig_seq_filled),
      .sig_ctrl_done(sig_ctrl_done),
      .sig_ctrl_mismatch(sig_ctrl_mismatch),
      .sig_ctrl_elem(sig_ctrl_elem)
  );

  // fault pulse and record
  gmb_fault_rec_t fault_rec_q;
  logic fault_valid_q;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      fault_valid_q <= 1'b0;
      fault_rec_q   <= '0;
    end else begin
      fault_valid_q <= release_done && sig_ctrl_mismatch;
      if (release_done && sig_ctrl_mismatch) begin
        fault_rec_q.valid <= 1'b1;
        fault_rec_q.cause <= CAUSE_ONLINE;
        fault_rec_q.macro <= macro_q;
        fault_rec_q.elem  <= sig_ctrl_elem;
        fault_rec_q.where <= base_q;
      end
    end
  end

  assign online_fault_valid = fault_valid_q;
  assign online_fault_rec   = fault_rec_q;

  // counters
  logic [ONLINE_COUNT_W-1:0] windows_q;
  logic [ONLINE_COUNT_W-1:0] timeouts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windows_q  <= '0;
      timeouts_q <= '0;
    end else begin
      if (release_done) begin
        windows_q <= windows_q + ONLINE_COUNT_W'(1);
      end
      if (timed_out) begin
        timeouts_q <= timeouts_q + ONLINE_COUNT_W'(1);
      end
    end
  end

  always_comb begin
    online_access_status = '0;
    online_access_status.windows = windows_q;
    online_access_status.timeouts = timeouts_q;
    online_access_status.req = state_q == WIN_REQ;
    online_access_status.open = window_open;
    online_access_status.restore = (state_q == WIN_RESTORE) || (state_q == WIN_CLOSE);
    online_access_status.macro = macro_q;
  end

endmodule
