module gmb_tb_cover_top
  import gmb_pkg::*;
  import gmb_tb_pkg::*;
  import gmb_tb_cover_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1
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
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_addr,
    input logic [NUM_MACROS-1:0] mem_re,
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_raddr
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

  // a lane read of a faulty cell or of a coupling victim or decoder partner, taken from the
  // read port on a two-port macro
  logic [FAULT_KIND_W-1:0] kind;
  logic [1:0] latency;
  logic down;
  logic read;
  logic [ADDR_W-1:0] read_addr;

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
      if (MACRO_CFG[macro].ports == 2) begin
        read = mem_re[macro];
        read_addr = mem_raddr[macro];
      end else begin
        read = mem_ce[macro] && !mem_we[macro];
        read_addr = mem_addr[macro];
      end
      if (read && lane_run[macro]) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (slots[macro][slot].kind != FAULT_NONE &&
              (slots[macro][slot].addr_a == read_addr ||
               slots[macro][slot].addr_v == read_addr)) begin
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

  // fail entries written into the logs
  logic concurrent;
  logic [1:0] entry_latency;

  covergroup log_entry_cg;
    cp_source: coverpoint concurrent {bins operation = {0}; bins concurrent = {1};}
    cp_latency: coverpoint entry_latency {bins rl1 = {1}; bins rl2 = {2};}
    x_source_latency: cross cp_source, cp_latency;
  endgroup

  log_entry_cg log_entry = new();

  always @(posedge clk) begin
    for (int unsigned ctrl = 0; ctrl < CTRL_MAX; ctrl++) begin
      if (log_write[ctrl] && log_macro[ctrl] < NUM_MACROS) begin
        concurrent = log_concurrent[ctrl];
        entry_latency = 2'(MACRO_CFG[log_macro[ctrl]].read_latency);
        log_entry.sample();
      end
    end
  end

  // first and last concurrent read of an element against the boundary next to it
  cread_side_e side;
  boundary_e   boundary_kind;

  covergroup cread_boundary_cg;
    cp_side: coverpoint side {bins first = {CREAD_FIRST}; bins last = {CREAD_LAST};}
    cp_boundary: coverpoint boundary_kind {
      bins element = {BOUNDARY_ELEMENT};
      bins direction = {BOUNDARY_DIRECTION};
      bins pass = {BOUNDARY_PASS};
    }
    x_side_boundary: cross cp_side, cp_boundary;
  endgroup

  cread_boundary_cg cread_boundary = new();

  always @(posedge clk) begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (cread_last[macro]) begin
        side = CREAD_LAST;
        boundary_kind = cread_last_boundary[macro];
        cread_boundary.sample();
      end
      if (cread_first[macro]) begin
        side = CREAD_FIRST;
        boundary_kind = cread_first_boundary[macro];
        cread_boundary.sample();
      end
    end
  end

  // A lane holds LINK_STAGES + 1 cycles after the scheduler drops the run clock enable, so a
  // hold is put down to a full log or fail FIFO only where the stop came exactly that early.
  logic [LINK_STAGES:0] log_stop_delay = '0;
  logic hold_elem;
  logic hold_op;

  covergroup cread_stop_cg;
    cp_element: coverpoint hold_elem {bins hit = {1};}
    cp_operation: coverpoint hold_op {bins hit = {1};}
  endgroup

  cread_stop_cg cread_stop = new();

  always @(posedge clk) begin
    log_stop_delay[0] <= log_stop;
    for (int unsigned stage = 1; stage <= LINK_STAGES; stage++) begin
      log_stop_delay[stage] <= log_stop_delay[stage-1];
    end
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (lane_hold[macro] && log_stop_delay[LINK_STAGES] && MACRO_CFG[macro].ports == 2) begin
        hold_elem = lane_hold_cread_elem[macro];
        hold_op   = lane_hold_cread_op[macro];
        cread_stop.sample();
      end
    end
  end

  // online windows by the ports and read latency of their macro, and how they ended
  logic two_port;
  logic [1:0] window_latency;
  window_end_e window_end;

  covergroup window_port_cg;
    cp_ports: coverpoint two_port {bins single_port = {0}; bins two_port = {1};}
    cp_latency: coverpoint window_latency {bins rl1 = {1}; bins rl2 = {2};}
    cp_end: coverpoint window_end {bins done = {WINDOW_DONE}; bins restored = {WINDOW_RESTORED};}
    x_ports_latency: cross cp_ports, cp_latency;
    x_ports_end: cross cp_ports, cp_end;
  endgroup

  window_port_cg window_port = new();

  always @(posedge clk) begin
    for (int unsigned ctrl = 0; ctrl < CTRL_MAX; ctrl++) begin
      if ((window_done[ctrl] || window_restored[ctrl]) && window_macro[ctrl] < NUM_MACROS) begin
        two_port = MACRO_CFG[window_macro[ctrl]].ports == 2;
        window_latency = 2'(MACRO_CFG[window_macro[ctrl]].read_latency);
        window_end = window_restored[ctrl] ? WINDOW_RESTORED : WINDOW_DONE;
        window_port.sample();
      end
    end
  end

endmodule
