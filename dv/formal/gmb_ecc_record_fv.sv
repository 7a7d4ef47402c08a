module gmb_ecc_record_fv
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 2,
    parameter bit ANY_START = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input gmb_ecc_event_t [NUM_MACROS-1:0] events,
    input logic clear
);

  localparam int unsigned COUNT_W = 4;
  localparam logic [ECC_COUNT_W-1:0] COUNT_MAX = '1;

  // Two ECC entries of controller 0. At 2 macros they are macros 0 and 1. At 4 macros they
  // are macros 1 and 3, macro 0 is an ECC entry of controller 1 and macro 2 an entry of
  // controller 0 without ECC.
  function automatic gmb_macro_cfg_t [NUM_MACROS-1:0] make_table();
    gmb_macro_cfg_t [NUM_MACROS-1:0] table_cfg = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      table_cfg[macro].depth = DEPTH_W'(16);
      table_cfg[macro].width = WIDTH_W'(13);
      table_cfg[macro].data_width = WIDTH_W'(8);
      table_cfg[macro].read_latency = RL_W'(1);
      table_cfg[macro].ports = PORTS_W'(1);
    end
    if (NUM_MACROS == 4) begin
      table_cfg[0].ctrl = CTRL_IDX_W'(1);
      table_cfg[2].width = WIDTH_W'(8);
      table_cfg[2].data_width = '0;
    end
    return table_cfg;
  endfunction

  localparam gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = make_table();

  function automatic logic [NUM_MACROS-1:0] own_mask(bit with_ecc);
    logic [NUM_MACROS-1:0] mask = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      mask[macro] = MACRO_CFG[macro].ctrl == '0 && cfg_ecc(MACRO_CFG[macro]) == with_ecc;
    end
    return mask;
  endfunction

  localparam logic [NUM_MACROS-1:0] OWN_ECC = own_mask(1'b1);
  localparam logic [NUM_MACROS-1:0] OWN_PLAIN = own_mask(1'b0);

  gmb_ecc_record_t rec;
  logic fault_valid;
  logic [MACRO_IDX_W-1:0] fault_macro;
  logic [ADDR_W-1:0] fault_addr;

  gmb_ecc_record #(
      .CTRL_INDEX(0),
      .NUM_MACROS(NUM_MACROS),
      .MACRO_CFG (MACRO_CFG)
  ) u_record (
      .clk(clk),
      .rst_n(rst_n),
      .wrap_record_event(events),
      .access_record_clear(clear),
      .record_access_rec(rec),
      .record_fault_valid(fault_valid),
      .record_fault_macro(fault_macro),
      .record_fault_addr(fault_addr)
  );

  // Reset in the first cycle and free after it. With ANY_START the first cycle is free as
  // well, so the record and its pick stage start in any state, counts near their maximum
  // included, and the properties are checked from the third cycle on.
  logic [1:0] age_q = '0;
  logic settled;

  if (!ANY_START) begin : g_reset
    gmb_reset_fv #(
        .FREE(1'b1)
    ) u_reset (
        .clk  (clk),
        .rst_n(rst_n),
        .init ()
    );
  end

  always_ff @(posedge clk) begin
    if (age_q != 2'd2) begin
      age_q <= age_q + 1'b1;
    end
  end

  assign settled = !ANY_START || age_q == 2'd2;

  // only ECC entries raise events
  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (OWN_PLAIN[macro]) assume (!events[macro].valid);
    end
  end

  // reference pick of the cycle: the lowest macro index among the uncorrectable events,
  // else among the corrected ones
  typedef struct packed {
    logic [COUNT_W-1:0] corrected;
    logic [COUNT_W-1:0] uncorrectable;
    logic [MACRO_IDX_W-1:0] macro;
    logic [ADDR_W-1:0] addr;
    logic [SYND_W-1:0] syndrome;
  } pick_t;

  logic [NUM_MACROS-1:0] corrected_in;
  logic [NUM_MACROS-1:0] uncorrectable_in;
  logic [NUM_MACROS-1:0] candidates;
  pick_t pick;

  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      corrected_in[macro] = OWN_ECC[macro] && events[macro].valid && !events[macro].uncorrectable;
      uncorrectable_in[macro] = OWN_ECC[macro] && events[macro].valid &&
          events[macro].uncorrectable;
    end
    candidates = (uncorrectable_in != '0) ? uncorrectable_in : corrected_in;
  end

  always_comb begin
    pick = '0;
    pick.corrected = COUNT_W'($countones(corrected_in));
    pick.uncorrectable = COUNT_W'($countones(uncorrectable_in));
    for (int macro = NUM_MACROS - 1; macro >= 0; macro--) begin
      if (candidates[macro]) begin
        pick.macro = MACRO_IDX_W'(macro);
        pick.addr = events[macro].addr;
        pick.syndrome = events[macro].syndrome;
      end
    end
  end

  // the pick of one cycle, and one cycle later with the record it met
  pick_t pick_q;
  pick_t arrive_q;
  gmb_ecc_record_t base;
  gmb_ecc_record_t base_q;
  logic clear_q;
  logic held_q;
  logic reset_q;

  assign base = clear ? '0 : rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q   <= '0;
      arrive_q <= '0;
      base_q   <= '0;
      clear_q  <= 1'b0;
      held_q   <= 1'b0;
      reset_q  <= 1'b1;
    end else begin
      pick_q   <= pick;
      arrive_q <= pick_q;
      base_q   <= base;
      clear_q  <= clear;
      held_q   <= rec.valid;
      reset_q  <= 1'b0;
    end
  end

  function automatic logic [ECC_COUNT_W-1:0] saturated(logic [ECC_COUNT_W-1:0] count,
                                                       logic [COUNT_W-1:0] events_added);
    int unsigned total;
    total = int'(count) + int'(events_added);
    return (total > int'(COUNT_MAX)) ? COUNT_MAX : ECC_COUNT_W'(total);
  endfunction

  logic [COUNT_W:0] arrived;
  logic arrived_uncorrectable;
  logic taken;
  logic [COUNT_W:0] untaken;

  assign arrived = (COUNT_W + 1)'(arrive_q.corrected) + (COUNT_W + 1)'(arrive_q.uncorrectable);
  assign arrived_uncorrectable = arrive_q.uncorrectable != '0;
  assign taken = !base_q.valid && arrived != '0;
  assign untaken = arrived - (COUNT_W + 1)'(taken);

  always_comb begin
    // reset values: empty while rst_n is low and in the cycle after it
    if (!ANY_START && (!rst_n || reset_q)) begin
      assert (rec == '0);
      assert (!fault_valid);
    end

    if (rst_n && settled) begin
      // each class count rises by its events and stops at its maximum
      assert (rec.corrected == saturated(base_q.corrected, arrive_q.corrected));
      assert (rec.uncorrectable == saturated(base_q.uncorrectable, arrive_q.uncorrectable));

      // a first event is never replaced before a clear
      if (base_q.valid) begin
        assert (rec.valid && rec.ecc_class == base_q.ecc_class && rec.macro == base_q.macro &&
                rec.addr == base_q.addr && rec.syndrome == base_q.syndrome);
      end

      // an empty record takes the pick, uncorrectable first and then the lowest macro index
      if (!base_q.valid) assert (rec.valid == (arrived != '0));
      if (taken) begin
        assert (rec.ecc_class == (arrived_uncorrectable ? CLASS_UNCORRECTABLE : CLASS_CORRECTED));
        assert (rec.macro == arrive_q.macro);
        assert (rec.addr == arrive_q.addr && rec.syndrome == arrive_q.syndrome);
      end

      // every event that the record does not take sets overflow, and nothing else does
      assert (rec.overflow == (base_q.overflow || untaken != '0));

      // a clear keeps the events that reach the record in its cycle
      if (clear_q) begin
        assert (rec.corrected == ECC_COUNT_W'(arrive_q.corrected));
        assert (rec.uncorrectable == ECC_COUNT_W'(arrive_q.uncorrectable));
        assert (rec.valid == (arrived != '0));
        assert (rec.overflow == (arrived > (COUNT_W + 1)'(1)));
      end

      // the fault report's uncorrectable event of the lowest macro index
      assert (fault_valid == (pick_q.uncorrectable != '0));
      if (fault_valid) assert (fault_macro == pick_q.macro && fault_addr == pick_q.addr);
    end

    if (!ANY_START && rst_n) begin
      // an empty record has counted nothing
      if (!rec.valid) begin
        assert (rec.corrected == '0 && rec.uncorrectable == '0 && !rec.overflow);
      end
      if (rec.valid)
        assert (rec.ecc_class == CLASS_CORRECTED || rec.ecc_class == CLASS_UNCORRECTABLE);
    end
  end

  // Induction helpers on the record's pick stage, which holds the reference pick of the
  // previous cycle.
  always_comb begin
    if (rst_n && settled) begin
      assert (COUNT_W'(u_record.corrected_count_q) == pick_q.corrected);
      assert (COUNT_W'(u_record.uncorrectable_count_q) == pick_q.uncorrectable);
      assert (u_record.pick_valid_q == (pick_q.corrected != '0 || pick_q.uncorrectable != '0));
      assert (u_record.pick_uncorrectable_q == (pick_q.uncorrectable != '0));
      if (u_record.pick_valid_q) begin
        assert (u_record.pick_macro_q == pick_q.macro && u_record.pick_addr_q == pick_q.addr &&
                u_record.pick_syndrome_q == pick_q.syndrome);
      end
    end
  end

  // reachable cases
  always_comb begin
    if (rst_n && settled) begin
      cover (taken && arrive_q.corrected != '0 && arrive_q.uncorrectable != '0);
      cover (taken && arrive_q.corrected == COUNT_W'(2));
      cover (clear_q && held_q && rec.valid && rec.overflow);
      cover (base_q.valid && arrived != '0 && !base_q.overflow);
      if (ANY_START) cover (rec.uncorrectable == COUNT_MAX && base_q.uncorrectable != COUNT_MAX);
    end
  end

endmodule
