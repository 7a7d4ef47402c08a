module gmb_tb_cover_ecc_record
  import gmb_pkg::*;
  import gmb_tb_cover_pkg::*;
#(
    parameter int unsigned CTRL_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [$clog2(LANES_PER_CTRL+1)-1:0] corrected,
    input logic [$clog2(LANES_PER_CTRL+1)-1:0] uncorrectable,
    input logic clear,
    input gmb_ecc_record_t rec
);

  timeunit 1ps; timeprecision 1ps;

  event_mix_e mix;
  record_state_e state;
  record_state_e state_q = RECORD_EMPTY;
  logic overflow_q = 1'b0;
  logic [ECC_COUNT_W-1:0] corrected_q = '0;
  logic [ECC_COUNT_W-1:0] uncorrectable_q = '0;

  // events of the pick stage against the record that they update in this cycle
  always_comb begin
    if (corrected == '0 && uncorrectable == '0) mix = EVENTS_NONE;
    else if (corrected != '0 && uncorrectable != '0) mix = EVENTS_BOTH_CLASSES;
    else if (corrected > 1) mix = EVENTS_TWO_CORRECTED;
    else if (uncorrectable > 1) mix = EVENTS_TWO_UNCORRECTABLE;
    else mix = EVENTS_ONE;
    if (clear) state = RECORD_CLEARING;
    else if (rec.valid) state = RECORD_HOLDING;
    else state = RECORD_EMPTY;
  end

  // an overflow shows in the record one cycle after the events that set it
  always @(posedge clk) begin
    state_q <= state;
    overflow_q <= rec.overflow;
    corrected_q <= rec.corrected;
    uncorrectable_q <= rec.uncorrectable;
    gmb_tb_cover_pkg::record_events[CTRL_INDEX] <= rst_n ? mix : EVENTS_NONE;
    gmb_tb_cover_pkg::record_state[CTRL_INDEX] <= state;
    gmb_tb_cover_pkg::record_overflow_rise[CTRL_INDEX] <= rst_n && rec.overflow && !overflow_q;
    gmb_tb_cover_pkg::record_overflow_cause[CTRL_INDEX] <= state_q;
    gmb_tb_cover_pkg::record_corrected_full[CTRL_INDEX] <= rst_n && (&rec.corrected) &&
        !(&corrected_q);
    gmb_tb_cover_pkg::record_uncorrectable_full[CTRL_INDEX] <= rst_n && (&rec.uncorrectable) &&
        !(&uncorrectable_q);
  end

endmodule
