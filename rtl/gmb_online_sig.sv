module gmb_online_sig
  import gmb_pkg::*;
  import gmb_online_pkg::*;
#(
    parameter int unsigned SLOTS = 1,
    parameter gmb_macro_cfg_t [SLOTS-1:0] SLOT_CFG = '0,
    parameter int unsigned BUF_W = 8,
    parameter int unsigned LINK_STAGES = 1,
    localparam int unsigned SLOT_W = clog2_min1(SLOTS),
    localparam int unsigned SLOT_SPAN = 2 ** SLOT_W
) (
    input logic clk,
    input logic win_rst_n,

    input logic ctrl_sig_start,
    input logic ctrl_sig_restore,
    input logic [SLOT_W-1:0] ctrl_sig_slot,

    input online_tag_t seq_sig_tag,
    input online_tag_t seq_sig_issue,
    input logic [BUF_W-1:0] seq_sig_expect,
    input logic [SLOTS-1:0][DATA_W-1:0] wrap_sig_rdata,

    output logic sig_buf_write_en,
    output logic [BUF_ADDR_W-1:0] sig_buf_write_addr,
    output logic [BUF_W-1:0] sig_buf_write_data,
    output logic [WINDOW_W-1:0] sig_seq_filled,

    output logic sig_ctrl_done,
    output logic sig_ctrl_mismatch,
    output logic [ELEM_IDX_W-1:0] sig_ctrl_elem
);

  // A read on the window bus in cycle t returns to the hub in cycle t + 2L + RL. The tag
  // line holds the tags of the last 2L + 2 bus cycles, oldest last.
  localparam int unsigned TAG_DEPTH = 2 * LINK_STAGES + 2;

  // Entries past the last slot are zero, so that a read at any slot index is defined in the
  // netlist as in simulation.
  function automatic logic [SLOT_SPAN-1:0] slot_rl2();
    logic [SLOT_SPAN-1:0] rl2;
    rl2 = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      rl2[slot] = SLOT_CFG[slot].read_latency == 2'd2;
    end
    return rl2;
  endfunction

  localparam logic [SLOT_SPAN-1:0] SLOT_RL2 = slot_rl2();

  logic [SLOT_W-1:0] slot_q;
  logic rl2_q;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      slot_q <= '0;
      rl2_q  <= 1'b0;
    end else if (ctrl_sig_start) begin
      slot_q <= ctrl_sig_slot;
      rl2_q  <= SLOT_RL2[ctrl_sig_slot];
    end
  end

  // tag line
  online_tag_t [TAG_DEPTH-1:0] line_q;
  online_tag_t line_tap;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      line_q <= '0;
    end else begin
      line_q[0] <= seq_sig_tag;
      for (int unsigned stage = 1; stage < TAG_DEPTH; stage++) begin
        line_q[stage] <= line_q[stage-1];
      end
      if (ctrl_sig_start) begin
        for (int unsigned stage = 0; stage < TAG_DEPTH; stage++) begin
          line_q[stage].valid <= 1'b0;
        end
      end
    end
  end

  assign line_tap = rl2_q ? line_q[2*LINK_STAGES+1] : line_q[2*LINK_STAGES];

  // capture of the returning word
  logic [SLOT_SPAN-1:0][DATA_W-1:0] slot_rdata;
  logic cap_valid_q;
  online_tag_t cap_tag_q;
  logic [DATA_W-1:0] cap_data_q;

  always_comb begin
    slot_rdata = '0;
    slot_rdata[SLOTS-1:0] = wrap_sig_rdata;
  end

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      cap_valid_q <= 1'b0;
      cap_tag_q   <= '0;
    end else begin
      cap_valid_q <= line_tap.valid && !ctrl_sig_start && !ctrl_sig_restore;
      if (line_tap.valid) begin
        cap_tag_q <= line_tap;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_tap.valid) begin
      cap_data_q <= slot_rdata[slot_q];
    end
  end

  // prediction pass into the buffer
  logic [WINDOW_W-1:0] filled_q;

  assign sig_buf_write_en   = cap_valid_q && (cap_tag_q.phase == PHASE_PREDICT);
  assign sig_buf_write_addr = cap_tag_q.index;
  assign sig_buf_write_data = cap_data_q[BUF_W-1:0];

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      filled_q <= '0;
    end else if (ctrl_sig_start) begin
      filled_q <= '0;
    end else if (sig_buf_write_en) begin
      filled_q <= filled_q + WINDOW_W'(1);
    end
  end

  assign sig_seq_filled = filled_q;

  // predicted signatures, from the buffer as each read issues
  logic [SIG_W-1:0] expect_run_q;
  logic [SIG_W-1:0] expect_next;
  logic [READ_ELEMS-1:0][SIG_W-1:0] expect_sig_q;

  assign expect_next = sig_step(
      seq_sig_issue.first ? SIG_SEED : expect_run_q, sig_fold(DATA_W'(seq_sig_expect))
  );

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      expect_run_q <= '0;
      expect_sig_q <= '0;
    end else if (seq_sig_issue.valid) begin
      expect_run_q <= expect_next;
      if (seq_sig_issue.last) begin
        expect_sig_q[phase_elem(seq_sig_issue.phase)] <= expect_next;
      end
    end
  end

  // read signatures, from the words as they return
  logic [SIG_W-1:0] read_run_q;
  logic [SIG_W-1:0] read_next;
  logic read_take;
  logic result_valid_q;
  logic [ELEM_IDX_W-1:0] result_elem_q;
  logic [SIG_W-1:0] result_sig_q;

  assign read_take = cap_valid_q && (cap_tag_q.phase != PHASE_PREDICT);
  assign read_next = sig_step(cap_tag_q.first ? SIG_SEED : read_run_q, sig_fold(cap_data_q));

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      read_run_q <= '0;
      result_valid_q <= 1'b0;
      result_elem_q <= '0;
      result_sig_q <= '0;
    end else begin
      result_valid_q <= read_take && cap_tag_q.last && !ctrl_sig_start;
      if (read_take) begin
        read_run_q <= read_next;
      end
      if (read_take && cap_tag_q.last) begin
        result_elem_q <= phase_elem(cap_tag_q.phase);
        result_sig_q  <= read_next;
      end
    end
  end

  // comparison, one per element
  logic [SIG_W-1:0] expect_sig;
  logic differ;
  logic mismatch_q;
  logic [ELEM_IDX_W-1:0] mismatch_elem_q;

  always_comb begin
    expect_sig = '0;
    for (int unsigned elem = 0; elem < READ_ELEMS; elem++) begin
      if (result_elem_q == ELEM_IDX_W'(elem)) begin
        expect_sig = expect_sig_q[elem];
      end
    end
  end

  assign differ = result_valid_q && (result_sig_q != expect_sig);

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      mismatch_q <= 1'b0;
      mismatch_elem_q <= '0;
    end else if (ctrl_sig_start) begin
      mismatch_q <= 1'b0;
      mismatch_elem_q <= '0;
    end else if (differ && !mismatch_q) begin
      mismatch_q <= 1'b1;
      mismatch_elem_q <= result_elem_q;
    end
  end

  logic unused_tag;

  assign unused_tag = ^{seq_sig_issue.index, cap_tag_q.valid};

  assign sig_ctrl_done = result_valid_q && (result_elem_q == phase_elem(PHASE_ELEM4));
  assign sig_ctrl_mismatch = mismatch_q || differ;
  assign sig_ctrl_elem = mismatch_q ? mismatch_elem_q : result_elem_q;

endmodule
