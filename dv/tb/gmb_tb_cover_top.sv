module gmb_tb_cover_top
  import gmb_pkg::*;
  import gmb_tb_pkg::*;
  import gmb_tb_cover_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0
) (
    input logic clk,
    input logic tb_fault_we,
    input logic [MACRO_IDX_W-1:0] tb_fault_macro,
    input logic [FAULT_IDX_W-1:0] tb_fault_index,
    input logic [FAULT_KIND_W-1:0] tb_fault_kind,
    input logic [ADDR_W-1:0] tb_fault_addr_a,
    input logic [ADDR_W-1:0] tb_fault_addr_v,
    input logic [NUM_MACROS-1:0] mem_ce,
    input logic [NUM_MACROS-1:0] mem_we,
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_addr
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned SLOTS = 2 ** FAULT_IDX_W;

  typedef struct packed {
    logic [FAULT_KIND_W-1:0] kind;
    logic [ADDR_W-1:0] addr_a;
    logic [ADDR_W-1:0] addr_v;
  } slot_t;

  // copy of the fault tables, written through the same port as the SRAM models
  slot_t [NUM_MACROS-1:0][SLOTS-1:0] slots = '0;

  always @(posedge clk) begin
    if (tb_fault_we && tb_fault_macro < NUM_MACROS) begin
      slots[tb_fault_macro][tb_fault_index] <= '{
          kind: tb_fault_kind,
          addr_a: tb_fault_addr_a,
          addr_v: tb_fault_addr_v
      };
    end
  end

  // a lane read of a faulty cell or of a coupling victim or decoder partner
  logic [FAULT_KIND_W-1:0] kind;
  logic [1:0] latency;
  logic down;

  covergroup fault_read_cg;
    cp_kind: coverpoint kind {
      bins stuck = {FAULT_STUCK};
      bins trans_up = {FAULT_TRANS_UP};
      bins trans_down = {FAULT_TRANS_DOWN};
      bins cfin_rise = {FAULT_CFIN_RISE};
      bins cfin_fall = {FAULT_CFIN_FALL};
      bins cfid_rise = {FAULT_CFID_RISE};
      bins cfid_fall = {FAULT_CFID_FALL};
      bins ad_alias = {FAULT_AD_ALIAS};
      bins ad_multi = {FAULT_AD_MULTI};
      bins read_destr = {FAULT_READ_DESTR};
      bins retention = {FAULT_RETENTION};
    }
    cp_latency: coverpoint latency {bins rl1 = {1}; bins rl2 = {2};}
    cp_down: coverpoint down {bins up = {0}; bins down = {1};}
    x_kind_latency_dir: cross cp_kind, cp_latency, cp_down;
  endgroup

  fault_read_cg fault_read = new();

  always @(posedge clk) begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (mem_ce[macro] && !mem_we[macro] && lane_run[macro]) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (slots[macro][slot].kind != FAULT_NONE &&
              (slots[macro][slot].addr_a == mem_addr[macro] ||
               slots[macro][slot].addr_v == mem_addr[macro])) begin
            kind = slots[macro][slot].kind;
            latency = 2'(MACRO_CFG[macro].read_latency);
            down = lane_down[macro];
            fault_read.sample();
          end
        end
      end
    end
  end

  // where the lanes stand when a full log or fail FIFO stops the run clock
  logic log_stop_q = 1'b0;
  logic boundary;
  logic pause;
  logic last_address;

  covergroup log_stop_cg;
    cp_boundary: coverpoint boundary {bins hit = {1};}
    cp_pause: coverpoint pause {bins hit = {1};}
    cp_last_address: coverpoint last_address {bins hit = {1};}
  endgroup

  log_stop_cg log_stop_position = new();

  always @(posedge clk) begin
    log_stop_q <= log_stop;
    if (log_stop && !log_stop_q) begin
      for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
        if (lane_run[macro]) begin
          boundary = lane_boundary[macro];
          pause = lane_pause[macro];
          last_address = lane_last[macro];
          log_stop_position.sample();
        end
      end
    end
  end

  // collar mode changes, test mode over window over hold over functional
  collar_mode_e mode_q[NUM_MACROS] = '{default: COLLAR_FUNC};
  logic [5:0] change;

  covergroup mode_change_cg;
    cp_change: coverpoint change {
      bins func_to_test = {{COLLAR_FUNC, COLLAR_TEST}};
      bins test_to_func = {{COLLAR_TEST, COLLAR_FUNC}};
      bins func_to_window = {{COLLAR_FUNC, COLLAR_WINDOW}};
      bins window_to_func = {{COLLAR_WINDOW, COLLAR_FUNC}};
      bins func_to_hold = {{COLLAR_FUNC, COLLAR_HOLD}};
      bins hold_to_func = {{COLLAR_HOLD, COLLAR_FUNC}};
      bins hold_to_test = {{COLLAR_HOLD, COLLAR_TEST}};
      bins test_to_hold = {{COLLAR_TEST, COLLAR_HOLD}};
      bins window_to_hold = {{COLLAR_WINDOW, COLLAR_HOLD}};
      bins hold_to_window = {{COLLAR_HOLD, COLLAR_WINDOW}};
    }
  endgroup

  mode_change_cg mode_change = new();

  always @(posedge clk) begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      mode_q[macro] <= collar_mode[macro];
      if (collar_mode[macro] != mode_q[macro]) begin
        change = {mode_q[macro], collar_mode[macro]};
        mode_change.sample();
      end
    end
  end

  // online window phase against the resets and a functional burst of the window's owner
  logic [CTRL_MAX-1:0] rst_q = '1;
  logic [CTRL_MAX-1:0] func_rst_q = '1;
  logic [CTRL_MAX-1:0] held_q = '0;
  logic held;
  window_phase_e phase;
  window_event_e window_event;

  covergroup window_cg;
    cp_phase: coverpoint phase {
      bins req = {WINDOW_REQ};
      bins predict = {WINDOW_PREDICT};
      bins elem0 = {WINDOW_ELEM0};
      bins elem1 = {WINDOW_ELEM1};
      bins elem2 = {WINDOW_ELEM2};
      bins elem3 = {WINDOW_ELEM3};
      bins elem4 = {WINDOW_ELEM4};
      bins restore = {WINDOW_RESTORE};
    }
    cp_event: coverpoint window_event {
      bins rst = {WINDOW_RST}; bins func_rst = {WINDOW_FUNC_RST}; bins burst = {WINDOW_BURST};
    }
    x_phase_event: cross cp_phase, cp_event;
  endgroup

  window_cg window = new();

  always @(posedge clk) begin
    for (int unsigned ctrl = 0; ctrl < CTRL_MAX; ctrl++) begin
      phase = window_phase[ctrl];
      held  = func_held[window_macro[ctrl]];
      rst_q[ctrl] <= window_rst_n[ctrl];
      func_rst_q[ctrl] <= window_func_rst_n[ctrl];
      held_q[ctrl] <= held;
      if (phase != WINDOW_NONE) begin
        if (rst_q[ctrl] && !window_rst_n[ctrl]) begin
          window_event = WINDOW_RST;
          window.sample();
        end
        if (func_rst_q[ctrl] && !window_func_rst_n[ctrl]) begin
          window_event = WINDOW_FUNC_RST;
          window.sample();
        end
        if (!held_q[ctrl] && held) begin
          window_event = WINDOW_BURST;
          window.sample();
        end
      end
    end
  end

endmodule
