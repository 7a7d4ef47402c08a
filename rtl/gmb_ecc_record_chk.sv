module gmb_ecc_record_chk
  import gmb_pkg::*;
#(
    parameter int unsigned CTRL_INDEX = 0,
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0
) (
    input logic clk,
    input logic rst_n,
    input gmb_ecc_event_t [NUM_MACROS-1:0] wrap_record_event,
    input logic access_record_clear,
    input gmb_ecc_record_t rec_q,
    input logic record_fault_valid,
    input logic [MACRO_IDX_W-1:0] record_fault_macro,
    input logic [ADDR_W-1:0] record_fault_addr
);

  localparam int unsigned EVENT_CNT_W = $clog2(MACRO_MAX + 1);

  // events of this controller at the record's input
  logic [NUM_MACROS-1:0] in_corrected;
  logic [NUM_MACROS-1:0] in_uncorrectable;
  logic [EVENT_CNT_W-1:0] corrected_count;
  logic [EVENT_CNT_W-1:0] uncorrectable_count;
  logic [MACRO_IDX_W-1:0] lowest_uncorrectable;
  logic [MACRO_IDX_W-1:0] lowest_corrected;
  gmb_ecc_event_t first_uncorrectable;
  gmb_ecc_event_t first_corrected;
  gmb_ecc_record_t base;
  gmb_ecc_record_t expect_rec;
  gmb_ecc_record_t expect_q;
  logic checked_q;
  logic empty_q;
  logic kept_q;
  logic [1:0] primed_q;
  logic primed;
  logic [EVENT_CNT_W-1:0] corrected_q;
  logic [EVENT_CNT_W-1:0] uncorrectable_q;
  logic [EVENT_CNT_W-1:0] events_q;
  logic [MACRO_IDX_W-1:0] lowest_uncorrectable_q;
  logic [MACRO_IDX_W-1:0] lowest_corrected_q;
  gmb_ecc_event_t first_uncorrectable_q;
  gmb_ecc_event_t first_corrected_q;
  logic cleared_q;
  logic reset_q;
  logic [EVENT_CNT_W-1:0] arrived_corrected_q;
  logic [EVENT_CNT_W-1:0] arrived_uncorrectable_q;
  logic [$bits(gmb_ecc_class_e)+MACRO_IDX_W+ADDR_W+SYND_W-1:0] first_event;
  logic [$bits(gmb_ecc_class_e)+MACRO_IDX_W+ADDR_W+SYND_W-1:0] first_event_q;

  always_comb begin
    in_corrected = '0;
    in_uncorrectable = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (int'(MACRO_CFG[macro].ctrl) == CTRL_INDEX) begin
        in_corrected[macro] = wrap_record_event[macro].valid && !wrap_record_event[macro].uncorrectable;
        in_uncorrectable[macro] = wrap_record_event[macro].valid && wrap_record_event[macro].uncorrectable;
      end
    end
  end

  assign corrected_count = EVENT_CNT_W'($countones(in_corrected));
  assign uncorrectable_count = EVENT_CNT_W'($countones(in_uncorrectable));

  always_comb begin
    lowest_uncorrectable = '0;
    lowest_corrected = '0;
    first_uncorrectable = '0;
    first_corrected = '0;
    for (int macro = NUM_MACROS - 1; macro >= 0; macro--) begin
      if (in_uncorrectable[macro]) begin
        lowest_uncorrectable = MACRO_IDX_W'(macro);
        first_uncorrectable  = wrap_record_event[macro];
      end
      if (in_corrected[macro]) begin
        lowest_corrected = MACRO_IDX_W'(macro);
        first_corrected  = wrap_record_event[macro];
      end
    end
  end

  assign base = access_record_clear ? '0 : rec_q;

  // the events of one cycle reach the record two cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= '0;
      corrected_q <= '0;
      uncorrectable_q <= '0;
      lowest_uncorrectable_q <= '0;
      lowest_corrected_q <= '0;
      first_uncorrectable_q <= '0;
      first_corrected_q <= '0;
    end else begin
      primed_q <= {primed_q[0], 1'b1};
      corrected_q <= corrected_count;
      uncorrectable_q <= uncorrectable_count;
      lowest_uncorrectable_q <= lowest_uncorrectable;
      lowest_corrected_q <= lowest_corrected;
      first_uncorrectable_q <= first_uncorrectable;
      first_corrected_q <= first_corrected;
    end
  end

  assign primed = primed_q[1];
  assign first_event = {rec_q.ecc_class, rec_q.macro, rec_q.addr, rec_q.syndrome};
  assign events_q = corrected_q + uncorrectable_q;

  // the record of the next cycle: counts, overflow and the class and macro of a first event
  always_comb begin
    expect_rec = base;
    expect_rec.corrected = saturated(base.corrected, corrected_q);
    expect_rec.uncorrectable = saturated(base.uncorrectable, uncorrectable_q);
    expect_rec.overflow = base.overflow || (base.valid ? (events_q != 0) : (events_q > 1));
    if (!base.valid && (events_q != 0)) begin
      expect_rec.valid = 1'b1;
      expect_rec.ecc_class = (uncorrectable_q != 0) ? CLASS_UNCORRECTABLE : CLASS_CORRECTED;
      expect_rec.macro = (uncorrectable_q != 0) ? lowest_uncorrectable_q : lowest_corrected_q;
      expect_rec.addr = (uncorrectable_q != 0) ? first_uncorrectable_q.addr : first_corrected_q.addr;
      expect_rec.syndrome = (uncorrectable_q != 0) ?
          first_uncorrectable_q.syndrome : first_corrected_q.syndrome;
    end
  end

  function automatic logic [ECC_COUNT_W-1:0] saturated(logic [ECC_COUNT_W-1:0] count,
                                                       logic [EVENT_CNT_W-1:0] events);
    logic [ECC_COUNT_W:0] sum;
    sum = {1'b0, count} + (ECC_COUNT_W + 1)'(events);
    return sum[ECC_COUNT_W] ? '1 : sum[ECC_COUNT_W-1:0];
  endfunction

  // only ecc entries raise events
  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    if (int'(MACRO_CFG[macro].ctrl) == CTRL_INDEX && !cfg_ecc(MACRO_CFG[macro])) begin : g_plain
      no_event_without_ecc :
      assert property (@(posedge clk) disable iff (!rst_n) !wrap_record_event[macro].valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
      expect_q <= '0;
      empty_q <= 1'b0;
      kept_q <= 1'b0;
      first_event_q <= '0;
      cleared_q <= 1'b0;
      reset_q <= 1'b1;
      arrived_corrected_q <= '0;
      arrived_uncorrectable_q <= '0;
    end else begin
      checked_q <= primed;
      expect_q <= expect_rec;
      empty_q <= !base.valid;
      kept_q <= rec_q.valid && !access_record_clear;
      first_event_q <= first_event;
      cleared_q <= access_record_clear;
      reset_q <= 1'b0;
      arrived_corrected_q <= corrected_q;
      arrived_uncorrectable_q <= uncorrectable_q;
    end
  end

  // every event counted once, in its class
  corrected_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_q |-> rec_q.corrected == expect_q.corrected);

  uncorrectable_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_q |-> rec_q.uncorrectable == expect_q.uncorrectable);

  // an event that the record does not take sets overflow, and nothing else does
  overflow_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_q |-> rec_q.overflow == expect_q.overflow);

  // the first event of an empty record: uncorrectable first, then the lowest macro index
  first_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_q && empty_q |-> rec_q.valid == expect_q.valid);

  first_event_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_q && empty_q && rec_q.valid |->
      rec_q.ecc_class == expect_q.ecc_class && rec_q.macro == expect_q.macro);

  first_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_q && empty_q && rec_q.valid |->
      rec_q.addr == expect_q.addr && rec_q.syndrome == expect_q.syndrome);

  // A clear empties the record under the events that reach it in its own cycle, so those are
  // counted from 0 and one of them becomes the first event.
  clear_keeps_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_q && cleared_q |->
      rec_q.corrected == ECC_COUNT_W'(arrived_corrected_q) &&
      rec_q.uncorrectable == ECC_COUNT_W'(arrived_uncorrectable_q) &&
      rec_q.valid == (arrived_corrected_q + arrived_uncorrectable_q != 0) &&
      rec_q.overflow == (arrived_corrected_q + arrived_uncorrectable_q > 1));

  // empty in the cycle after a reset
  reset_empty :
  assert property (@(posedge clk) reset_q |-> rec_q == '0 && !record_fault_valid);

  // the first event stays until a clear
  first_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_q |-> rec_q.valid && first_event == first_event_q);

  valid_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_q.valid |-> rec_q.ecc_class inside {CLASS_CORRECTED, CLASS_UNCORRECTABLE});

  empty_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_q.valid |-> !rec_q.overflow && (rec_q.corrected == '0) && (rec_q.uncorrectable == '0));

  // the fault report sees the uncorrectable event of the lowest macro index
  fault_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      primed |-> record_fault_valid == (uncorrectable_q != 0));

  fault_macro :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_fault_valid |-> record_fault_macro == lowest_uncorrectable_q &&
      record_fault_addr == first_uncorrectable_q.addr);

endmodule

bind gmb_ecc_record gmb_ecc_record_chk #(
    .CTRL_INDEX(CTRL_INDEX),
    .NUM_MACROS(NUM_MACROS),
    .MACRO_CFG (MACRO_CFG)
) u_ecc_record_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wrap_record_event(wrap_record_event),
    .access_record_clear(access_record_clear),
    .rec_q(rec_q),
    .record_fault_valid(record_fault_valid),
    .record_fault_macro(record_fault_macro),
    .record_fault_addr(record_fault_addr)
);
