module gmb_repair_seg
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    input logic rst_n,
    input logic func_rst_n,
    input logic win_rst_n,

    input logic wrap_seg_hold,
    input logic wrap_seg_shift,
    input logic wrap_seg_si,
    input logic wrap_seg_capture,
    input logic wrap_seg_update,
    input logic wrap_seg_update_all,
    input gmb_bira_t bira_seg_result,

    output logic seg_wrap_so,
    output logic seg_wrap_loaded,
    output gmb_repair_t seg_bira_in_use,
    output gmb_repair_t seg_mem_repair
);

  localparam int ROWS = int'(CFG.spare_rows);
  localparam int COLS = int'(CFG.spare_cols);
  // a slot is its enable in bit 0 and its address above, as in the fuse record
  localparam int unsigned ROW_SLOT_W = 1 + ROW_W;
  localparam int unsigned COL_SLOT_W = 1 + BIT_IDX_W;
  localparam int unsigned SEG_W = ROWS * ROW_SLOT_W + COLS * COL_SLOT_W;

  localparam int unsigned SLOTS_W = SPARE_MAX * (ROW_SLOT_W + COL_SLOT_W);

  // slots in chain order from the top bit down: rows 0 and 1, then columns 0 and 1
  function automatic logic [SEG_W-1:0] pack(gmb_repair_t repair);
    logic [SLOTS_W-1:0] bits;
    bits = '0;
    for (int row = 0; row < ROWS; row++) begin
      bits = bits << ROW_SLOT_W;
      if (repair.row_en[row]) begin
        bits[ROW_SLOT_W-1:0] = {repair.row_addr[row], 1'b1};
      end
    end
    for (int col = 0; col < COLS; col++) begin
      bits = bits << COL_SLOT_W;
      if (repair.col_en[col]) begin
        bits[COL_SLOT_W-1:0] = {repair.col_addr[col], 1'b1};
      end
    end
    return bits[SEG_W-1:0];
  endfunction

  function automatic gmb_repair_t unpack(logic [SEG_W-1:0] bits);
    gmb_repair_t repair;
    logic [SLOTS_W-1:0] rest;
    repair = '0;
    rest   = SLOTS_W'(bits);
    for (int index = 0; index < COLS; index++) begin
      repair.col_en[COLS-1-index] = rest[0];
      repair.col_addr[COLS-1-index] = rest[0] ? rest[COL_SLOT_W-1:1] : '0;
      rest = rest >> COL_SLOT_W;
    end
    for (int index = 0; index < ROWS; index++) begin
      repair.row_en[ROWS-1-index] = rest[0];
      repair.row_addr[ROWS-1-index] = rest[0] ? rest[ROW_SLOT_W-1:1] : '0;
      rest = rest >> ROW_SLOT_W;
    end
    return repair;
  endfunction

  logic [SEG_W-1:0] shift_q;
  gmb_repair_t repair_q;
  gmb_repair_t held_q;
  logic loaded_q;
  gmb_repair_t wanted;
  logic update_take;
  logic unused_bira;

  // what a soft repair would leave on the outputs
  assign wanted = (bira_seg_result.done && bira_seg_result.repairable) ?
      bira_seg_result.alloc : repair_q;

  // shift stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else if (wrap_seg_capture) begin
      shift_q <= pack(wanted);
    end else if (wrap_seg_shift) begin
      shift_q <= {wrap_seg_si, shift_q[SEG_W-1:1]};
    end
  end

  assign seg_wrap_so = shift_q[0];

  // update stage, kept through rst_n
  assign update_take = wrap_seg_update_all || (wrap_seg_update && !loaded_q);

  always_ff @(posedge clk or negedge func_rst_n) begin
    if (!func_rst_n) begin
      repair_q <= '0;
      loaded_q <= 1'b0;
    end else if (update_take) begin
      repair_q <= unpack(shift_q);
      loaded_q <= 1'b1;
    end
  end

  assign unused_bira = ^{
      bira_seg_result.not_analysed, bira_seg_result.row_new, bira_seg_result.col_new
  };

  // An online window reads and writes back its words through one repair, so the outputs
  // keep their value while the window holds the macro. A reset, load or soft repair in that
  // time reaches them at the release.
  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      held_q <= '0;
    end else if (!wrap_seg_hold) begin
      held_q <= repair_q;
    end
  end

  // The analysis takes the update stage, not the held outputs, because a run cleared during
  // a window starts at its release and tests through the update stage.
  assign seg_wrap_loaded = loaded_q;
  assign seg_bira_in_use = repair_q;
  assign seg_mem_repair  = wrap_seg_hold ? held_q : repair_q;

endmodule
