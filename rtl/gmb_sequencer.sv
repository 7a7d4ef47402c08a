module gmb_sequencer
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    input logic rst_n,
    input logic run_en,

    input logic issue_seq_clear,
    input logic issue_seq_start,
    input gmb_prog_t issue_seq_prog,
    input gmb_bg_e issue_seq_bg,
    input logic [WALK_W-1:0] issue_seq_walk_passes,
    input logic issue_seq_either_down,

    input  logic addr_seq_range_empty_next,
    input  logic addr_seq_elem_end,
    output logic seq_addr_load,
    output logic seq_addr_load_down,
    output logic seq_addr_step,

    output logic seq_issue_valid,
    output logic seq_issue_write,
    output logic seq_issue_invert,
    output logic [ELEM_IDX_W-1:0] seq_issue_elem,
    output logic [OP_IDX_W-1:0] seq_issue_op,
    output logic [WALK_W-1:0] seq_issue_walk,
    output logic seq_issue_cread,
    output logic seq_issue_cread_invert,
    output logic seq_issue_busy,
    output logic seq_issue_last
);

  localparam int unsigned OPS_W = 2 * PROG_OPS;
  localparam int unsigned WIDTH = int'(CFG.width) > 0 ? int'(CFG.width) : 1;
  localparam bit TWO_PORT = cfg_two_port(CFG);

  // next element that issues anything, in program order
  typedef struct packed {
    logic wrap;
    logic [ELEM_IDX_W-1:0] index;
  } successor_t;

  // one element of one pass
  typedef struct packed {
    logic [ELEM_IDX_W-1:0] index;
    logic [WALK_W-1:0] pass;
    logic final_elem;
    logic pause;
    logic [OP_IDX_W-1:0] op_last;
    logic [OPS_W-1:0] ops;
  } elem_state_t;

  // the same, with what is needed once on entry
  typedef struct packed {
    elem_state_t state;
    logic down;
    logic [ELEM_ARG_W-1:0] pause_left;
    logic pause_last;
  } slot_t;

  function automatic logic [ELEM_IDX_W-1:0] lowest_set(logic [PROG_ELEMS-1:0] mask);
    logic [ELEM_IDX_W-1:0] index;
    index = '0;
    for (int elem = PROG_ELEMS - 1; elem >= 0; elem--) begin
      if (mask[elem]) index = ELEM_IDX_W'(elem);
    end
    return index;
  endfunction

  // the elements of mask after its lowest one
  function automatic logic [PROG_ELEMS-1:0] above_lowest(logic [PROG_ELEMS-1:0] mask);
    logic [PROG_ELEMS-1:0] rest;
    logic seen;
    seen = 1'b0;
    for (int unsigned elem = 0; elem < PROG_ELEMS; elem++) begin
      rest[elem] = mask[elem] && seen;
      seen = seen || mask[elem];
    end
    return rest;
  endfunction

  function automatic successor_t [PROG_ELEMS-1:0] successor_table(logic [PROG_ELEMS-1:0] issuing);
    successor_t [PROG_ELEMS-1:0] successor;
    logic [PROG_ELEMS-1:0] later;
    for (int unsigned elem = 0; elem < PROG_ELEMS; elem++) begin
      later = issuing & ~PROG_ELEMS'((2 << elem) - 1);
      successor[elem].wrap = ~|later;
      successor[elem].index = |later ? lowest_set(later) : lowest_set(issuing);
    end
    return successor;
  endfunction

  function automatic slot_t make_slot(gmb_dir_e dir, logic [OP_CNT_W-1:0] op_count,
                                      logic [ELEM_ARG_W-1:0] arg, logic [ELEM_IDX_W-1:0] index,
                                      logic [WALK_W-1:0] pass, logic final_elem, logic either_down);
    slot_t slot;
    slot.state.index = index;
    slot.state.pass = pass;
    slot.state.final_elem = final_elem;
    slot.state.pause = dir == DIR_PAUSE;
    if (op_count == '0) begin
      slot.state.op_last = '0;
    end else if (op_count > OP_CNT_W'(PROG_OPS)) begin
      slot.state.op_last = OP_IDX_W'(PROG_OPS - 1);
    end else begin
      slot.state.op_last = op_count - OP_IDX_W'(1);
    end
    slot.state.ops = arg[OPS_W-1:0];
    slot.down = dir == DIR_DOWN || (dir == DIR_EITHER && either_down);
    slot.pause_left = arg == '0 ? '0 : arg - ELEM_ARG_W'(1);
    slot.pause_last = arg <= ELEM_ARG_W'(1);
    return slot;
  endfunction

  // start stage, run cycle s
  logic prepare_q;
  (* keep *) logic prepare_addr_q;
  logic first_addr_load_q;
  logic first_down_q;
  logic [ELEM_IDX_W-1:0] start_index;
  gmb_dir_e start_dir;
  logic [PROG_ELEMS-1:0] start_rest;
  logic either_down_q;
  logic [WALK_W-1:0] pass_last_q;
  logic nothing_q;
  successor_t [PROG_ELEMS-1:0] successor_q;
  logic [ELEM_IDX_W-1:0] first_index_q;
  logic walking;
  logic [WALK_W-1:0] walk_passes;
  logic [PROG_ELEMS-1:0] count_mask;
  logic [PROG_ELEMS-1:0] pause_mask;
  logic [PROG_ELEMS-1:0] active_next;

  assign walking = issue_seq_bg == BG_WALK1 || issue_seq_bg == BG_WALK0;
  assign walk_passes = issue_seq_walk_passes == '0 || int'(issue_seq_walk_passes) > WIDTH
      ? WALK_W'(WIDTH) : issue_seq_walk_passes;

  for (genvar elem = 0; elem < PROG_ELEMS; elem++) begin : g_mask
    assign count_mask[elem] = ELEM_CNT_W'(elem) < issue_seq_prog.elem_count;
    assign pause_mask[elem] = issue_seq_prog.elems[elem].dir == DIR_PAUSE;
  end

  // first-pass slot of every element, built ahead of the element choice
  slot_t [PROG_ELEMS-1:0] elem_slot;

  for (genvar elem = 0; elem < PROG_ELEMS; elem++) begin : g_slot
    assign elem_slot[elem] = make_slot(
        issue_seq_prog.elems[elem].dir,
        issue_seq_prog.elems[elem].op_count,
        issue_seq_prog.elems[elem].arg,
        ELEM_IDX_W'(elem),
        '0,
        1'b0,
        either_down_q
    );
  end

  // Elements that issue anything. The range check is taken in the start cycle, when the
  // address generator takes its range, to keep it out of the preparation stage.
  assign active_next = count_mask & (pause_mask | {PROG_ELEMS{!addr_seq_range_empty_next}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepare_q <= 1'b0;
      prepare_addr_q <= 1'b0;
    end else if (issue_seq_clear) begin
      prepare_q <= 1'b0;
      prepare_addr_q <= 1'b0;
    end else if (run_en) begin
      prepare_q <= issue_seq_start;
      prepare_addr_q <= issue_seq_start;
    end
  end

  // The first element's index, and its load and direction for the address generator, are
  // taken in the start cycle, because the preparation stage's selects are too late for them.
  assign start_index = lowest_set(active_next);
  assign start_dir   = issue_seq_prog.elems[start_index].dir;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_addr_load_q <= 1'b0;
      first_down_q <= 1'b0;
    end else if (run_en && issue_seq_start) begin
      first_addr_load_q <= (|active_next) && (start_dir != DIR_PAUSE);
      first_down_q <= (start_dir == DIR_DOWN) || ((start_dir == DIR_EITHER) && issue_seq_either_down);
    end
  end

  // The successor table and the step to the second element are taken with the first index,
  // so that the preparation stage selects its slots by registers alone.
  assign start_rest = above_lowest(active_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      either_down_q <= 1'b0;
      pass_last_q   <= '0;
      nothing_q     <= 1'b1;
      successor_q   <= '0;
      first_index_q <= '0;
    end else if (run_en && issue_seq_start) begin
      either_down_q <= issue_seq_either_down;
      pass_last_q   <= walking ? walk_passes - WALK_W'(1) : '0;
      nothing_q     <= ~|active_next;
      successor_q   <= successor_table(active_next);
      first_index_q <= start_index;
    end
  end

  // preparation stage, run cycle s + 1, and issue stage, run cycles s + 2 to e
  logic run_q;
  elem_state_t elem_q;
  slot_t next_elem_q;
  successor_t next_step_q;
  logic [OP_IDX_W-1:0] op_q;
  logic [OPS_W-1:0] ops_q;
  logic op_is_last_q;
  logic [ELEM_ARG_W-1:0] pause_left_q;
  logic pause_last_q;

  logic elem_done;
  logic elem_load;
  logic lane_end;
  slot_t first_slot;
  slot_t elem_source;
  logic source_down_unused;
  logic [WALK_W-1:0] pass_base;
  slot_t next_source;

  // next_step_q leads next_elem_q by one element (in the preparation stage it is the step
  // from the first element), which keeps the successor lookup off the slot select.
  always_comb begin
    first_slot = elem_slot[first_index_q];
    first_slot.state.final_elem = pass_last_q == '0 && next_step_q.wrap;
  end

  assign pass_base = prepare_q ? '0 : next_elem_q.state.pass;

  always_comb begin
    next_source = elem_slot[next_step_q.index];
    next_source.state.pass = pass_base + WALK_W'(next_step_q.wrap);
    next_source.state.final_elem = next_source.state.pass == pass_last_q
        && successor_q[next_step_q.index].wrap;
  end

  assign elem_done = elem_q.pause ? pause_last_q : op_is_last_q && addr_seq_elem_end;
  assign lane_end = run_q && elem_done && elem_q.final_elem;
  assign elem_load = (prepare_q && !nothing_q) || (run_q && elem_done && !elem_q.final_elem);
  assign elem_source = prepare_q ? first_slot : next_elem_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else if (issue_seq_clear) begin
      run_q <= 1'b0;
    end else if (run_en) begin
      if (issue_seq_start) begin
        run_q <= 1'b0;
      end else if (prepare_q) begin
        run_q <= !nothing_q;
      end else if (lane_end) begin
        run_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_q <= '0;
      next_elem_q <= '0;
    end else if (run_en && elem_load) begin
      elem_q <= elem_source.state;
      next_elem_q <= next_source;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_step_q <= '0;
    end else if (run_en && issue_seq_start) begin
      next_step_q.wrap  <= ~|start_rest;
      next_step_q.index <= |start_rest ? lowest_set(start_rest) : start_index;
    end else if (run_en && elem_load) begin
      next_step_q <= successor_q[next_step_q.index];
    end
  end

  // operation within the element
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= '0;
      ops_q <= '0;
      op_is_last_q <= 1'b0;
    end else if (run_en && elem_load) begin
      op_q <= '0;
      ops_q <= elem_source.state.ops;
      op_is_last_q <= elem_source.state.op_last == '0;
    end else if (run_en && run_q && !elem_q.pause) begin
      if (op_is_last_q) begin
        op_q <= '0;
        ops_q <= elem_q.ops;
        op_is_last_q <= elem_q.op_last == '0;
      end else begin
        op_q <= op_q + OP_IDX_W'(1);
        ops_q <= ops_q >> 2;
        op_is_last_q <= op_q + OP_IDX_W'(1) == elem_q.op_last;
      end
    end
  end

  // pause length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_left_q <= '0;
      pause_last_q <= 1'b0;
    end else if (run_en && elem_load) begin
      pause_left_q <= elem_source.pause_left;
      pause_last_q <= elem_source.pause_last;
    end else if (run_en && run_q && elem_q.pause) begin
      pause_left_q <= pause_left_q - ELEM_ARG_W'(1);
      pause_last_q <= pause_left_q == ELEM_ARG_W'(1);
    end
  end

  // Concurrent reads of a two-port macro, kept beside ops_q. Each enable is cleared where
  // its operation is a read or its element a pause, so the issue stage needs no decode.
  if (TWO_PORT) begin : g_cread
    logic [PROG_ELEMS-1:0][OPS_W-1:0] elem_creads;
    logic [OPS_W-1:0] elem_creads_q;
    logic [OPS_W-1:0] next_creads_q;
    logic [OPS_W-1:0] creads_q;
    logic [OPS_W-1:0] source_creads;

    for (genvar elem = 0; elem < PROG_ELEMS; elem++) begin : g_elem
      assign elem_creads[elem] = issue_seq_prog.elems[elem].dir == DIR_PAUSE ? '0
          : issue_seq_prog.elems[elem].arg[CREAD_LSB+:OPS_W]
          & (issue_seq_prog.elems[elem].arg[OPS_W-1:0] | {PROG_OPS{2'b01}});
    end

    assign source_creads = prepare_q ? elem_creads[first_index_q] : next_creads_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        elem_creads_q <= '0;
        next_creads_q <= '0;
      end else if (run_en && elem_load) begin
        elem_creads_q <= source_creads;
        next_creads_q <= elem_creads[next_step_q.index];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        creads_q <= '0;
      end else if (run_en && elem_load) begin
        creads_q <= source_creads;
      end else if (run_en && run_q && !elem_q.pause) begin
        creads_q <= op_is_last_q ? elem_creads_q : creads_q >> 2;
      end
    end

    assign seq_issue_cread = creads_q[1];
    assign seq_issue_cread_invert = creads_q[0];
  end else begin : g_no_cread
    assign seq_issue_cread = 1'b0;
    assign seq_issue_cread_invert = 1'b0;
  end

  assign seq_addr_load = prepare_addr_q ? first_addr_load_q
      : run_q && elem_done && !elem_q.final_elem && !next_elem_q.state.pause;
  assign seq_addr_load_down = prepare_addr_q ? first_down_q : next_elem_q.down;
  assign source_down_unused = elem_source.down;
  assign seq_addr_step = run_q && !elem_q.pause && op_is_last_q && !addr_seq_elem_end;

  assign seq_issue_valid = run_q && !elem_q.pause;
  assign seq_issue_write = ops_q[1];
  assign seq_issue_invert = ops_q[0];
  assign seq_issue_elem = elem_q.index;
  assign seq_issue_op = op_q;
  assign seq_issue_walk = elem_q.pass;
  assign seq_issue_busy = prepare_q || run_q;
  assign seq_issue_last = lane_end || (prepare_q && nothing_q);

endmodule
