module gmb_ecc_record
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
    output gmb_ecc_record_t record_access_rec,

    // uncorrectable event of the lowest macro index, for the fault report
    output logic record_fault_valid,
    output logic [MACRO_IDX_W-1:0] record_fault_macro,
    output logic [ADDR_W-1:0] record_fault_addr
);

  localparam int unsigned EVENT_CNT_W = $clog2(LANES_PER_CTRL + 1);

  typedef logic [LANES_PER_CTRL-1:0][MACRO_IDX_W-1:0] lane_macros_t;

  // the controller's ecc entries in macro order; only they can raise an event
  function automatic int unsigned ecc_lane_count();
    int unsigned count = 0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (int'(MACRO_CFG[macro].ctrl) == CTRL_INDEX && cfg_ecc(MACRO_CFG[macro])) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic lane_macros_t ecc_lane_macros();
    lane_macros_t macros = '0;
    int unsigned  lane = 0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (int'(MACRO_CFG[macro].ctrl) == CTRL_INDEX && cfg_ecc(MACRO_CFG[macro])) begin
        macros[lane] = MACRO_IDX_W'(macro);
        lane++;
      end
    end
    return macros;
  endfunction

  localparam int unsigned LANES = ecc_lane_count();
  localparam int unsigned LANE_SLOTS = (LANES == 0) ? 1 : LANES;
  localparam lane_macros_t LANE_MACRO = ecc_lane_macros();

  if (LANES > LANES_PER_CTRL) begin : g_bad_lanes
    $error("controller %0d has %0d ecc entries, more than %0d", CTRL_INDEX, LANES, LANES_PER_CTRL);
  end

  // events of the cycle
  gmb_ecc_event_t [LANE_SLOTS-1:0] lane_event;
  logic [LANE_SLOTS-1:0] lane_uncorrectable;
  logic [LANE_SLOTS-1:0] lane_corrected;
  logic [LANE_SLOTS-1:0] lane_candidate;
  logic [LANE_SLOTS-1:0] lane_lower;
  logic [LANE_SLOTS-1:0] lane_pick;
  logic [EVENT_CNT_W-1:0] corrected_count;
  logic [EVENT_CNT_W-1:0] uncorrectable_count;
  logic pick_any;
  logic [MACRO_IDX_W-1:0] pick_macro;
  logic [ADDR_W-1:0] pick_addr;
  logic [SYND_W-1:0] pick_syndrome;

  // pick stage
  logic [EVENT_CNT_W-1:0] corrected_count_q;
  logic [EVENT_CNT_W-1:0] uncorrectable_count_q;
  logic pick_valid_q;
  logic pick_uncorrectable_q;
  logic [MACRO_IDX_W-1:0] pick_macro_q;
  logic [ADDR_W-1:0] pick_addr_q;
  logic [SYND_W-1:0] pick_syndrome_q;

  // record stage
  gmb_ecc_record_t base;
  gmb_ecc_record_t rec_d;
  gmb_ecc_record_t rec_q;
  logic [EVENT_CNT_W:0] event_count;
  logic take;

  if (LANES == 0) begin : g_no_lanes
    logic unused_events;

    assign unused_events = ^wrap_record_event;
    assign lane_event = '0;
  end else begin : g_lanes
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign lane_event[lane] = wrap_record_event[LANE_MACRO[lane]];
    end

    if (LANES < NUM_MACROS) begin : g_other
      logic [NUM_MACROS-1:0] lane_used;
      logic unused_events;

      always_comb begin
        lane_used = '0;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          lane_used = lane_used | (NUM_MACROS'(1) << LANE_MACRO[lane]);
        end
      end

      always_comb begin
        unused_events = 1'b0;
        for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
          if (!lane_used[macro]) begin
            unused_events = unused_events ^ (^wrap_record_event[macro]);
          end
        end
      end
    end
  end

  // counts per class and the pick: uncorrectable first, then the lowest macro index
  always_comb begin
    for (int unsigned lane = 0; lane < LANE_SLOTS; lane++) begin
      lane_uncorrectable[lane] = lane_event[lane].valid && lane_event[lane].uncorrectable;
      lane_corrected[lane] = lane_event[lane].valid && !lane_event[lane].uncorrectable;
    end
  end

  assign corrected_count = EVENT_CNT_W'($countones(lane_corrected));
  assign uncorrectable_count = EVENT_CNT_W'($countones(lane_uncorrectable));
  assign pick_any = (lane_corrected != '0) || (lane_uncorrectable != '0);
  assign lane_candidate = (lane_uncorrectable != '0) ? lane_uncorrectable : lane_corrected;

  // each lane sees the OR of the candidates below it, a tree of its own
  for (genvar lane = 0; lane < LANE_SLOTS; lane++) begin : g_lower
    localparam logic [LANE_SLOTS-1:0] BELOW = LANE_SLOTS'((LANE_SLOTS + 1)'(1) << lane) - 1'b1;

    assign lane_lower[lane] = (lane_candidate & BELOW) != '0;
  end

  assign lane_pick = lane_candidate & ~lane_lower;

  always_comb begin
    pick_macro = '0;
    pick_addr = '0;
    pick_syndrome = '0;
    for (int unsigned lane = 0; lane < LANE_SLOTS; lane++) begin
      if (lane_pick[lane]) begin
        pick_macro = pick_macro | LANE_MACRO[lane];
        pick_addr = pick_addr | lane_event[lane].addr;
        pick_syndrome = pick_syndrome | lane_event[lane].syndrome;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_count_q <= '0;
      uncorrectable_count_q <= '0;
      pick_valid_q <= 1'b0;
      pick_uncorrectable_q <= 1'b0;
    end else begin
      corrected_count_q <= corrected_count;
      uncorrectable_count_q <= uncorrectable_count;
      pick_valid_q <= pick_any;
      pick_uncorrectable_q <= (lane_uncorrectable != '0);
    end
  end

  // a controller without ecc entries never takes an event, so its pick is tied off
  if (LANES == 0) begin : g_no_pick
    logic unused_pick;

    assign unused_pick = ^{pick_macro, pick_addr, pick_syndrome};
    assign pick_macro_q = '0;
    assign pick_addr_q = '0;
    assign pick_syndrome_q = '0;
  end else begin : g_pick
    always_ff @(posedge clk) begin
      if (pick_any) begin
        pick_macro_q <= pick_macro;
        pick_addr_q <= pick_addr;
        pick_syndrome_q <= pick_syndrome;
      end
    end
  end

  // Record update. A clear empties the record under the events of its own cycle, so those
  // are counted and one of them becomes the first event.
  assign base = access_record_clear ? '0 : rec_q;
  assign event_count = {1'b0, corrected_count_q} + {1'b0, uncorrectable_count_q};
  assign take = !base.valid && pick_valid_q;

  always_comb begin
    rec_d = base;
    rec_d.corrected = saturating_add(base.corrected, corrected_count_q);
    rec_d.uncorrectable = saturating_add(base.uncorrectable, uncorrectable_count_q);
    rec_d.overflow = base.overflow || (base.valid ? pick_valid_q : (event_count > 1));
    if (take) begin
      rec_d.valid = 1'b1;
      rec_d.ecc_class = pick_uncorrectable_q ? CLASS_UNCORRECTABLE : CLASS_CORRECTED;
      rec_d.macro = pick_macro_q;
      rec_d.addr = pick_addr_q;
      rec_d.syndrome = pick_syndrome_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q <= '0;
    end else if (access_record_clear || pick_valid_q) begin
      rec_q <= rec_d;
    end
  end

  assign record_access_rec  = rec_q;
  assign record_fault_valid = pick_valid_q && pick_uncorrectable_q;
  assign record_fault_macro = pick_macro_q;
  assign record_fault_addr  = pick_addr_q;

  function automatic logic [ECC_COUNT_W-1:0] saturating_add(logic [ECC_COUNT_W-1:0] count,
                                                            logic [EVENT_CNT_W-1:0] events);
    logic [ECC_COUNT_W:0] sum;
    sum = {1'b0, count} + (ECC_COUNT_W + 1)'(events);
    return sum[ECC_COUNT_W] ? '1 : sum[ECC_COUNT_W-1:0];
  endfunction

endmodule
