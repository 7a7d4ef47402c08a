module gmb_tb_cover_ecc
  import gmb_pkg::*;
  import gmb_tb_cover_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0
) (
    input logic clk
);

  timeunit 1ps; timeprecision 1ps;

  // log entries of ecc entries by the mode of their run
  entry_kind_e entry_kind;

  covergroup ecc_entry_cg;
    cp_kind: coverpoint entry_kind {
      bins raw = {ENTRY_RAW};
      bins through_none = {ENTRY_THROUGH_NONE};
      bins through_corrected = {ENTRY_THROUGH_CORRECTED};
      bins through_info = {ENTRY_THROUGH_INFO};
      bins through_uncorrectable = {ENTRY_THROUGH_UNCORRECTABLE};
      bins inject1_none = {ENTRY_INJECT1_NONE};
      bins inject1_corrected = {ENTRY_INJECT1_CORRECTED};
      bins inject1_uncorrectable = {ENTRY_INJECT1_UNCORRECTABLE};
      bins inject2_none = {ENTRY_INJECT2_NONE};
      bins inject2_corrected = {ENTRY_INJECT2_CORRECTED};
    }
  endgroup

  ecc_entry_cg ecc_entry = new();

  function automatic entry_kind_e kind_of(gmb_ecc_mode_e mode, gmb_ecc_class_e ecc_class,
                                          logic info);
    case (mode)
      ECC_RAW: return (ecc_class == CLASS_NONE && !info) ? ENTRY_RAW : ENTRY_OTHER;
      ECC_THROUGH: begin
        if (info) return (ecc_class == CLASS_CORRECTED) ? ENTRY_THROUGH_INFO : ENTRY_OTHER;
        case (ecc_class)
          CLASS_NONE: return ENTRY_THROUGH_NONE;
          CLASS_CORRECTED: return ENTRY_THROUGH_CORRECTED;
          CLASS_UNCORRECTABLE: return ENTRY_THROUGH_UNCORRECTABLE;
          default: return ENTRY_OTHER;
        endcase
      end
      ECC_INJECT1: begin
        if (info) return ENTRY_OTHER;
        case (ecc_class)
          CLASS_NONE: return ENTRY_INJECT1_NONE;
          CLASS_CORRECTED: return ENTRY_INJECT1_CORRECTED;
          CLASS_UNCORRECTABLE: return ENTRY_INJECT1_UNCORRECTABLE;
          default: return ENTRY_OTHER;
        endcase
      end
      default: begin
        if (info) return ENTRY_OTHER;
        case (ecc_class)
          CLASS_NONE: return ENTRY_INJECT2_NONE;
          CLASS_CORRECTED: return ENTRY_INJECT2_CORRECTED;
          default: return ENTRY_OTHER;
        endcase
      end
    endcase
  endfunction

  always @(posedge clk) begin
    for (int unsigned ctrl = 0; ctrl < CTRL_MAX; ctrl++) begin
      if (log_write[ctrl] && log_macro[ctrl] < NUM_MACROS && cfg_ecc(
              MACRO_CFG[log_macro[ctrl]]
          )) begin
        entry_kind = kind_of(ecc_mode[log_macro[ctrl]], log_class[ctrl], log_info[ctrl]);
        ecc_entry.sample();
      end
    end
  end

  // test writes that invert raw bits, by where the inverted bits lie
  inject_kind_e inject_kind;

  covergroup ecc_inject_cg;
    cp_kind: coverpoint inject_kind {
      bins single_data = {INJECT1_DATA};
      bins single_check = {INJECT1_CHECK};
      bins double_data = {INJECT2_DATA};
      bins double_data_check = {INJECT2_DATA_CHECK};
      bins double_check = {INJECT2_CHECK};
      bins double_wrap = {INJECT2_WRAP};
    }
  endgroup

  ecc_inject_cg ecc_inject_write = new();

  always @(posedge clk) begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (ecc_inject[macro] != INJECT_NONE) begin
        inject_kind = ecc_inject[macro];
        ecc_inject_write.sample();
      end
    end
  end

  // the mode of every ecc lane that a full log or fail FIFO stops
  logic log_stop_q = 1'b0;
  gmb_ecc_mode_e stop_mode;

  covergroup ecc_stop_cg;
    cp_mode: coverpoint stop_mode {bins raw = {ECC_RAW}; bins through = {ECC_THROUGH};}
  endgroup

  ecc_stop_cg ecc_stop = new();

  always @(posedge clk) begin
    log_stop_q <= log_stop;
    if (log_stop && !log_stop_q) begin
      for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
        if (lane_run[macro] && cfg_ecc(MACRO_CFG[macro])) begin
          stop_mode = ecc_mode[macro];
          ecc_stop.sample();
        end
      end
    end
  end

  // functional events of one controller that reach its error record together
  event_mix_e events;
  record_state_e state;

  covergroup ecc_event_cg;
    cp_events: coverpoint events {
      bins two_corrected = {EVENTS_TWO_CORRECTED};
      bins two_uncorrectable = {EVENTS_TWO_UNCORRECTABLE};
      bins both_classes = {EVENTS_BOTH_CLASSES};
    }
    cp_state: coverpoint state {bins empty = {RECORD_EMPTY}; bins holding = {RECORD_HOLDING};}
    cp_clear: coverpoint state {bins clearing = {RECORD_CLEARING};}
    x_events_state: cross cp_events, cp_state;
  endgroup

  ecc_event_cg ecc_event = new();

  always @(posedge clk) begin
    for (int unsigned ctrl = 0; ctrl < CTRL_MAX; ctrl++) begin
      if (record_events[ctrl] != EVENTS_NONE) begin
        events = record_events[ctrl];
        state  = record_state[ctrl];
        ecc_event.sample();
      end
    end
  end

  // OVERFLOW by the record that the events met, and the counts at 0xFFFF
  record_state_e overflow_cause;

  covergroup ecc_overflow_cg;
    cp_cause: coverpoint overflow_cause {
      bins same_cycle = {RECORD_EMPTY};
      bins held = {RECORD_HOLDING};
      bins at_clear = {RECORD_CLEARING};
    }
  endgroup

  ecc_overflow_cg ecc_overflow = new();

  gmb_ecc_class_e full_class;

  covergroup ecc_count_cg;
    cp_full: coverpoint full_class {
      bins corrected = {CLASS_CORRECTED}; bins uncorrectable = {CLASS_UNCORRECTABLE};
    }
  endgroup

  ecc_count_cg ecc_count = new();

  always @(posedge clk) begin
    for (int unsigned ctrl = 0; ctrl < CTRL_MAX; ctrl++) begin
      if (record_overflow_rise[ctrl]) begin
        overflow_cause = record_overflow_cause[ctrl];
        ecc_overflow.sample();
      end
      if (record_corrected_full[ctrl]) begin
        full_class = CLASS_CORRECTED;
        ecc_count.sample();
      end
      if (record_uncorrectable_full[ctrl]) begin
        full_class = CLASS_UNCORRECTABLE;
        ecc_count.sample();
      end
    end
  end

endmodule
