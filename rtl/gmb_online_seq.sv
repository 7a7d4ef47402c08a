module gmb_online_seq
  import gmb_pkg::*;
  import gmb_online_pkg::*;
#(
    parameter int unsigned SLOTS = 1,
    parameter gmb_macro_cfg_t [SLOTS-1:0] SLOT_CFG = '0,
    parameter int unsigned BUF_W = 8,
    localparam int unsigned SLOT_W = clog2_min1(SLOTS),
    localparam int unsigned SLOT_SPAN = 2 ** SLOT_W
) (
    input logic clk,
    input logic win_rst_n,

    input logic ctrl_seq_start,
    input logic ctrl_seq_stop,
    input logic ctrl_seq_drive,
    input logic [SLOT_W-1:0] ctrl_seq_slot,
    input logic [WIN_POS_W-1:0] ctrl_seq_base,
    input logic [WINDOW_W-1:0] ctrl_seq_count,
    output logic seq_ctrl_march_done,
    output logic seq_ctrl_restore_done,

    input logic [WINDOW_W-1:0] sig_seq_filled,
    output logic seq_buf_read_en,
    output logic [BUF_ADDR_W-1:0] seq_buf_read_addr,
    input logic [BUF_W-1:0] buf_seq_read_data,

    output gmb_win_down_t seq_hub_win,
    output online_tag_t seq_sig_tag,
    output online_tag_t seq_sig_issue,
    output logic [BUF_W-1:0] seq_sig_expect
);

  // Entries past the last slot are zero, so that a read at any slot index is defined in the
  // netlist as in simulation.
  function automatic logic [SLOT_SPAN-1:0][BUF_W-1:0] slot_masks();
    logic [SLOT_SPAN-1:0][BUF_W-1:0] masks;
    masks = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned bit_index = 0; bit_index < BUF_W; bit_index++) begin
        masks[slot][bit_index] = bit_index < int'(SLOT_CFG[slot].width);
      end
    end
    return masks;
  endfunction

  localparam logic [SLOT_SPAN-1:0][BUF_W-1:0] SLOT_MASK = slot_masks();

  // window held for the sequencer
  logic [SLOT_W-1:0] slot_q;
  logic [WIN_POS_W-1:0] base_q;
  logic [WIN_POS_W-1:0] top_q;
  logic [BUF_ADDR_W-1:0] last_q;
  logic [WINDOW_W-1:0] written_q;
  logic restore_q;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      slot_q <= '0;
      base_q <= '0;
      top_q  <= '0;
      last_q <= '0;
    end else if (ctrl_seq_start) begin
      slot_q <= ctrl_seq_slot;
      base_q <= ctrl_seq_base;
      top_q  <= ctrl_seq_base + WIN_POS_W'(ctrl_seq_count) - WIN_POS_W'(1);
      last_q <= BUF_ADDR_W'(ctrl_seq_count - WINDOW_W'(1));
    end
  end

  // S0: the next operation to issue
  online_op_t s0_q;
  online_op_t s0_step;
  online_op_t restore_first;
  logic s0_fire;
  logic s0_wait;
  logic s0_at_top;
  logic s0_at_bottom;

  function automatic online_op_t elem_start(online_phase_e phase, logic [WIN_POS_W-1:0] base,
                                            logic [WIN_POS_W-1:0] top, logic [BUF_ADDR_W-1:0] last);
    online_op_t op;
    op = '0;
    op.valid = 1'b1;
    op.phase = phase;
    op.index = phase_down(phase) ? last : '0;
    op.pos = phase_down(phase) ? top : base;
    return op;
  endfunction

  assign s0_at_top = s0_q.index == last_q;
  assign s0_at_bottom = s0_q.index == '0;

  always_comb begin
    s0_step = s0_q;
    case (s0_q.phase)
      PHASE_PREDICT, PHASE_ELEM4: begin
        if (s0_at_top) begin
          s0_step = (s0_q.phase == PHASE_PREDICT) ? elem_start(PHASE_ELEM0, base_q, top_q, last_q) :
              '0;
        end else begin
          s0_step.index = s0_q.index + BUF_ADDR_W'(1);
          s0_step.pos   = s0_q.pos + WIN_POS_W'(1);
        end
      end
      PHASE_ELEM0, PHASE_ELEM1: begin
        if (!s0_q.write) begin
          s0_step.write = 1'b1;
        end else if (s0_at_top) begin
          s0_step = elem_start(online_phase_e'(s0_q.phase + 3'd1), base_q, top_q, last_q);
        end else begin
          s0_step.write = 1'b0;
          s0_step.index = s0_q.index + BUF_ADDR_W'(1);
          s0_step.pos   = s0_q.pos + WIN_POS_W'(1);
        end
      end
      PHASE_ELEM2, PHASE_ELEM3: begin
        if (!s0_q.write) begin
          s0_step.write = 1'b1;
        end else if (s0_at_bottom) begin
          s0_step = elem_start(online_phase_e'(s0_q.phase + 3'd1), base_q, top_q, last_q);
        end else begin
          s0_step.write = 1'b0;
          s0_step.index = s0_q.index - BUF_ADDR_W'(1);
          s0_step.pos   = s0_q.pos - WIN_POS_W'(1);
        end
      end
      default: begin
        if (WINDOW_W'(s0_q.index) + WINDOW_W'(1) == written_q) begin
          s0_step = '0;
        end else begin
          s0_step.index = s0_q.index + BUF_ADDR_W'(1);
          s0_step.pos   = s0_q.pos + WIN_POS_W'(1);
        end
      end
    endcase

    // first and last read of each element, for the signatures
    s0_step.first = !s0_step.write && (s0_step.index == (phase_down(s0_step.phase) ? last_q : '0));
    s0_step.last  = !s0_step.write && (s0_step.index == (phase_down(s0_step.phase) ? '0 : last_q));
  end

  // write back every word written so far, in up order from the window's first word
  always_comb begin
    restore_first = '0;
    restore_first.valid = written_q != '0;
    restore_first.phase = PHASE_RESTORE;
    restore_first.write = 1'b1;
    restore_first.pos = base_q;
  end

  // the first element reads and writes word i only once the prediction pass has buffered it
  assign s0_wait = (s0_q.phase == PHASE_ELEM0) && !s0_q.write &&
      (WINDOW_W'(s0_q.index) == sig_seq_filled);
  assign s0_fire = s0_q.valid && !s0_wait && !ctrl_seq_stop;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      s0_q <= '0;
      written_q <= '0;
      restore_q <= 1'b0;
    end else if (ctrl_seq_start) begin
      s0_q <= '0;
      s0_q.valid <= 1'b1;
      s0_q.phase <= PHASE_PREDICT;
      s0_q.pos <= ctrl_seq_base;
      written_q <= '0;
      restore_q <= 1'b0;
    end else if (ctrl_seq_stop) begin
      s0_q <= restore_first;
      restore_q <= 1'b1;
    end else if (s0_fire) begin
      s0_q <= s0_step;
      if ((s0_q.phase == PHASE_ELEM0) && s0_q.write) begin
        written_q <= written_q + WINDOW_W'(1);
      end
    end
  end

  assign seq_ctrl_march_done = s0_fire && (s0_q.phase == PHASE_ELEM4) && s0_at_top;
  assign seq_ctrl_restore_done = restore_q && !s0_q.valid;

  // buffered word for the prediction of a read and the data of its write
  assign seq_buf_read_en = s0_fire && (s0_q.phase != PHASE_PREDICT);
  assign seq_buf_read_addr = s0_q.index;

  // S1: buffer data in hand
  online_op_t s1_q;
  logic [BUF_W-1:0] s1_mask;
  logic [BUF_W-1:0] s1_write_data;
  logic [SLOT_SPAN-1:0][ADDR_W-1:0] slot_addr;
  logic [ADDR_W-1:0] s1_addr;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= s0_fire;
      if (s0_fire) begin
        s1_q <= s0_q;
      end
    end
  end

  for (genvar slot = 0; slot < SLOT_SPAN; slot++) begin : g_map
    if (slot < SLOTS) begin : g_used
      assign slot_addr[slot] = win_addr(
          SLOT_CFG[slot].col_mux_log2, SLOT_CFG[slot].scramble, s1_q.pos
      );
    end else begin : g_unused
      assign slot_addr[slot] = '0;
    end
  end

  assign s1_addr = slot_addr[slot_q];
  assign s1_mask = SLOT_MASK[slot_q];

  assign seq_sig_issue.valid = s1_q.valid && !s1_q.write &&
      (s1_q.phase != PHASE_PREDICT) && (s1_q.phase != PHASE_RESTORE);
  assign seq_sig_issue.phase = s1_q.phase;
  assign seq_sig_issue.index = s1_q.index;
  assign seq_sig_issue.first = s1_q.first;
  assign seq_sig_issue.last = s1_q.last;
  assign seq_sig_expect = buf_seq_read_data ^ (phase_read_inv(s1_q.phase) ? s1_mask : '0);
  assign s1_write_data = buf_seq_read_data ^ (phase_write_inv(s1_q.phase) ? s1_mask : '0);

  // window bus word and the tag of its read
  gmb_win_down_t win_q;
  online_tag_t   tag_q;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      win_q <= '0;
      tag_q <= '0;
    end else begin
      win_q.open <= ctrl_seq_drive || s1_q.valid;
      win_q.ce   <= s1_q.valid;
      if (s1_q.valid) begin
        win_q.we <= s1_q.write;
        win_q.addr <= s1_addr;
        win_q.wdata <= DATA_W'(s1_write_data);
      end
      tag_q.valid <= s1_q.valid && !s1_q.write;
      tag_q.phase <= s1_q.phase;
      tag_q.index <= s1_q.index;
      tag_q.first <= s1_q.first;
      tag_q.last  <= s1_q.last;
    end
  end

  assign seq_hub_win = win_q;
  assign seq_sig_tag = tag_q;

endmodule
