module gmb_online_chk
  import gmb_pkg::*;
  import gmb_online_pkg::*;
#(
    parameter int unsigned CTRL_INDEX = 0,
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1,
    parameter int unsigned SETTINGS_W = 1,
    parameter int unsigned SLOTS = 1,
    localparam int unsigned SLOT_W = clog2_min1(SLOTS)
) (
    input logic clk,
    input logic win_rst_n,
    input logic sched_online_active,
    input logic online_sched_busy,
    input logic enable_sync,
    input logic active_sync,
    input logic live_ok,
    input logic take,
    input logic window_open,
    input logic [NUM_MACROS-1:0] online_win_req,
    input logic [NUM_MACROS-1:0] win_gnt,
    input gmb_win_down_t online_hub_win,
    input logic [MACRO_IDX_W-1:0] online_hub_win_macro,
    input online_tag_t seq_sig_tag,
    input logic reset_seen,
    input logic seq_stop,
    input logic [WIN_POS_W-1:0] base_q,
    input logic [WINDOW_W-1:0] words_set,
    input logic [WINDOW_W-1:0] count_q,
    input logic [ONLINE_TIMEOUT_W-1:0] timeout_last_q,
    input logic [SETTINGS_W-1:0] settings_q,
    input logic [MACRO_IDX_W-1:0] macro_q,
    input logic [SLOT_W-1:0] cand_slot_q,
    input logic [SLOT_W-1:0] prev_slot_q,
    input logic [SLOT_W-1:0] slot_q,
    input logic [SLOT_W-1:0] seq_slot_q,
    input logic [SLOT_W-1:0] sig_slot_q
);

  localparam int unsigned AGE_W = ONLINE_TIMEOUT_W + 1;

  // pin address of a window position, written from the addressing rules
  function automatic logic [ADDR_W-1:0] expected_addr(gmb_macro_cfg_t cfg, int unsigned pos);
    int unsigned col_mux = 1 << cfg.col_mux_log2;
    int unsigned row = pos / col_mux;
    int unsigned col = pos % col_mux;
    int unsigned logical_row = row;
    int unsigned logical_col = 0;
    for (int unsigned j = 0; j < int'(cfg.scramble.row_bits); j++) begin
      logical_row[j] = row[cfg.scramble.row_sel[j]] ^ cfg.scramble.row_inv[j];
    end
    for (int unsigned j = 0; j < int'(cfg.col_mux_log2); j++) begin
      logical_col[j] = col[cfg.scramble.col_sel[j]] ^ cfg.scramble.col_inv[j];
    end
    return ADDR_W'(logical_row * col_mux + logical_col);
  endfunction

  gmb_macro_cfg_t cfg;
  logic req_any;
  logic [NUM_MACROS-1:0] gnt_q;
  logic gnt_now;
  logic withdraw;
  logic granted_q;
  logic [AGE_W-1:0] age_q;

  // the owner's grant counts a cycle after it is driven, while the request is up then
  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      gnt_q <= '0;
    end else begin
      gnt_q <= win_gnt;
    end
  end

  assign cfg = MACRO_CFG[online_hub_win_macro];
  assign req_any = |online_win_req;
  assign gnt_now = |(online_win_req & gnt_q);
  assign withdraw = !enable_sync || active_sync || reset_seen;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      granted_q <= 1'b0;
      age_q <= '0;
    end else if (!req_any) begin
      granted_q <= 1'b0;
      age_q <= '0;
    end else if (gnt_now) begin
      granted_q <= 1'b1;
    end else if (!granted_q) begin
      age_q <= age_q + AGE_W'(1);
    end
  end

  // slot indices name a slot of this controller
  assert property (@(posedge clk) disable iff (!win_rst_n)
      (int'(cand_slot_q) < SLOTS) && (int'(prev_slot_q) < SLOTS))
  else $error("next slot index past the controller's last slot");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      (int'(slot_q) < SLOTS) && (int'(seq_slot_q) < SLOTS) && (int'(sig_slot_q) < SLOTS))
  else $error("window slot index past the controller's last slot");

  // one request, for the macro on the window bus
  assert property (@(posedge clk) disable iff (!win_rst_n) $onehot0(online_win_req))
  else $error("more than one window requested by one engine");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      req_any |-> online_win_req[online_hub_win_macro])
  else $error("window requested for a macro other than the window bus's");

  assert property (@(posedge clk) disable iff (!win_rst_n) req_any && $past(
      req_any
  ) |-> $stable(
      online_win_req
  ) && $stable(
      online_hub_win_macro
  ))
  else $error("request moved to another macro");

  // request held until grant or timeout
  assert property (@(posedge clk) disable iff (!win_rst_n)
      req_any && !granted_q && !gnt_now && !withdraw && (age_q < AGE_W'(timeout_last_q))
      |=> req_any)
  else $error("window request dropped before its timeout");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      req_any && !granted_q && !gnt_now && (age_q == AGE_W'(timeout_last_q)) |=> !req_any)
  else $error("window request held past its timeout");

  assert property (@(posedge clk) disable iff (!win_rst_n) $rose(
      req_any
  ) |-> $past(
      !withdraw
  ) && $past(
      !withdraw, 2
  ))
  else $error("window requested while a run is active, the engine is disabled or in reset");

  // settings only from live registers, and fixed from the request to the release
  assert property (@(posedge clk) disable iff (!win_rst_n) take |-> live_ok && !withdraw)
  else $error("settings registered while the registers may be in reset");

  assert property (@(posedge clk) disable iff (!win_rst_n) req_any && $past(
      req_any
  ) |-> $stable(
      settings_q
  ) && $stable(
      macro_q
  ) && $stable(
      base_q
  ) && $stable(
      words_set
  ) && $stable(
      count_q
  ) && $stable(
      timeout_last_q
  ))
  else $error("window settings changed while the window is requested or open");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      granted_q && req_any |-> online_sched_busy && window_open)
  else $error("open window not reported busy to the scheduler");

  assert property (@(posedge clk) disable iff (!win_rst_n) req_any |-> online_sched_busy)
  else $error("request not reported busy to the scheduler");

  assert property (@(posedge clk) disable iff (!win_rst_n) window_open |-> req_any)
  else $error("window open without a request");

  // Once the scheduler has seen the engine quiet in a run, it may put macros into test
  // mode, so no request may rise until the run ends.
  logic run_quiet_q;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      run_quiet_q <= 1'b0;
    end else if (!sched_online_active) begin
      run_quiet_q <= 1'b0;
    end else if (!online_sched_busy) begin
      run_quiet_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!win_rst_n) run_quiet_q |-> !$rose(req_any))
  else $error("window requested in a run after the engine reported no request");

  // bus only inside the window, closed at the collar no later than the release
  assert property (@(posedge clk) disable iff (!win_rst_n) online_hub_win.ce |-> online_hub_win.open)
  else $error("window operation without the open bit");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      online_hub_win.open |-> granted_q && req_any)
  else $error("window bus open outside a granted window");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      online_hub_win.open |-> ##LINK_STAGES req_any)
  else $error("window bus still open at the collar after the release");

  // The macro takes the bus at the rising edge of clk, so the bus must not move while clk
  // is low. A change there comes from an asynchronous path that a falling-edge monitor misses.
  // The two-state simulator settles every start value at time 0, which is left out.
  always @(online_hub_win) begin
    assert ($time == 0 || win_rst_n !== 1'b1 || clk !== 1'b0)
    else $error("window bus changed while clk is low");
  end

  // window sizes and positions
  logic [MACRO_MAX-1:0][WIN_POS_W-1:0] next_pos_q;
  int unsigned expected_count;

  always_comb begin
    expected_count = int'(cfg.depth) - int'(next_pos_q[online_hub_win_macro]);
    if (expected_count > int'(words_set)) begin
      expected_count = int'(words_set);
    end
  end

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      next_pos_q <= '0;
    end else if ($rose(req_any)) begin
      next_pos_q[online_hub_win_macro] <= (int'(base_q) + int'(count_q) >= int'(cfg.depth)) ? '0 :
          base_q + WIN_POS_W'(count_q);
    end
  end

  assert property (@(posedge clk) disable iff (!win_rst_n) $rose(
      req_any
  ) |-> base_q == next_pos_q[online_hub_win_macro] && int'(count_q) == expected_count &&
      count_q != '0)
  else $error("window does not follow the macro's previous one");

  // writes only inside the registered window
  logic write_inside;

  always_comb begin
    write_inside = 1'b0;
    for (int unsigned index = 0; index < WINDOW_MAX; index++) begin
      if ((index < int'(count_q)) && (online_hub_win.addr == expected_addr(
              cfg, int'(base_q) + index
          ))) begin
        write_inside = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!win_rst_n)
      online_hub_win.ce && online_hub_win.we |-> write_inside)
  else $error("window write outside the registered window");

  // strict March order on the bus, then the write-back of every written word
  online_phase_e phase_q;
  int unsigned index_q;
  logic write_q;
  logic march_end_q;
  logic restore_q;
  logic restore_seen_q;
  int unsigned restore_next_q;
  logic [WINDOW_MAX-1:0] written_q;
  logic [WINDOW_MAX-1:0] restored_q;
  logic op_restore;
  int unsigned op_index;
  int unsigned last;

  assign last = int'(count_q) - 1;
  assign op_restore = seq_sig_tag.phase == PHASE_RESTORE;
  assign op_index = op_restore ? restore_next_q : index_q;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      restore_q <= 1'b0;
    end else if (gnt_now && !granted_q) begin
      restore_q <= 1'b0;
    end else if (seq_stop) begin
      restore_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      phase_q <= PHASE_PREDICT;
      index_q <= 0;
      write_q <= 1'b0;
      march_end_q <= 1'b0;
      restore_seen_q <= 1'b0;
      restore_next_q <= 0;
      written_q <= '0;
      restored_q <= '0;
    end else if (gnt_now && !granted_q) begin
      phase_q <= PHASE_PREDICT;
      index_q <= 0;
      write_q <= 1'b0;
      march_end_q <= 1'b0;
      restore_seen_q <= 1'b0;
      restore_next_q <= 0;
      written_q <= '0;
      restored_q <= '0;
    end else if (online_hub_win.ce && op_restore) begin
      restore_seen_q <= 1'b1;
      restore_next_q <= restore_next_q + 1;
      restored_q[restore_next_q] <= 1'b1;
    end else if (online_hub_win.ce) begin
      if (write_q) begin
        written_q[index_q] <= 1'b1;
      end
      case (phase_q)
        PHASE_PREDICT, PHASE_ELEM4: begin
          if (index_q == last) begin
            march_end_q <= phase_q == PHASE_ELEM4;
            phase_q <= (phase_q == PHASE_PREDICT) ? PHASE_ELEM0 : PHASE_RESTORE;
            index_q <= 0;
          end else begin
            index_q <= index_q + 1;
          end
        end
        PHASE_ELEM0, PHASE_ELEM1, PHASE_ELEM2, PHASE_ELEM3: begin
          if (!write_q) begin
            write_q <= 1'b1;
          end else if (index_q == (phase_down(phase_q) ? 0 : last)) begin
            phase_q <= online_phase_e'(phase_q + 3'd1);
            index_q <= phase_down(online_phase_e'(phase_q + 3'd1)) ? last : 0;
            write_q <= 1'b0;
          end else begin
            index_q <= phase_down(phase_q) ? index_q - 1 : index_q + 1;
            write_q <= 1'b0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assert property (@(posedge clk) disable iff (!win_rst_n)
      online_hub_win.ce && !op_restore |->
      !restore_seen_q && !march_end_q && (online_hub_win.we == write_q) &&
      (online_hub_win.addr == expected_addr(
      cfg, int'(base_q) + index_q
  )))
  else $error("window operation out of March order");

  assert property (@(posedge clk) disable iff (!win_rst_n)
      online_hub_win.ce && op_restore |->
      restore_q && online_hub_win.we && written_q[restore_next_q] &&
      (online_hub_win.addr == expected_addr(
      cfg, int'(base_q) + restore_next_q
  )))
  else $error("write-back of a word the window did not write");

  assert property (@(posedge clk) disable iff (!win_rst_n) $fell(
      req_any
  ) && granted_q |-> restore_q ? ((written_q & ~restored_q) == '0) : march_end_q)
  else $error("window released before its test or its write-back finished");

  // offline time
  int unsigned offline_q;
  int unsigned bound;
  int unsigned read_lat;
  int unsigned loop;
  int unsigned expected_offline;

  assign bound = 16 * int'(count_q) + 32;
  assign read_lat = (cfg.read_latency == 2'd2) ? 2 : 1;
  assign loop = 2 * LINK_STAGES + read_lat;
  assign expected_offline = ((int'(count_q) + 1 > loop + 5) ? int'(count_q) + 1 : loop + 5) +
      9 * int'(count_q) + loop + 3;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      offline_q <= 0;
    end else if (!granted_q || !req_any) begin
      offline_q <= 0;
    end else begin
      offline_q <= offline_q + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!win_rst_n) $fell(
      req_any
  ) && granted_q |-> offline_q <= bound)
  else $error("window kept the macro offline for %0d cycles, over %0d", offline_q, bound);

  assert property (@(posedge clk) disable iff (!win_rst_n) $fell(
      req_any
  ) && granted_q && !restore_q |-> offline_q == expected_offline)
  else $error("window offline time %0d differs from %0d", offline_q, expected_offline);

endmodule
