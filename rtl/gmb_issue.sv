module gmb_issue
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    input logic rst_n,
    input logic run_en,
    input logic run_clear,
    input logic lane_start,
    input logic lane_abort,
    input gmb_prog_t prog,
    input gmb_settings_t settings,
    output gmb_issue_t issue_lane_op,
    output logic issue_lane_busy,
    output logic issue_lane_last
);

  logic issue_seq_clear;
  logic seq_addr_load;
  logic seq_addr_load_down;
  logic seq_addr_step;
  logic addr_seq_range_empty_next;
  logic addr_seq_elem_end;

  logic seq_issue_valid;
  logic seq_issue_write;
  logic seq_issue_invert;
  logic [ELEM_IDX_W-1:0] seq_issue_elem;
  logic [OP_IDX_W-1:0] seq_issue_op;
  logic [WALK_W-1:0] seq_issue_walk;
  logic seq_issue_cread;
  logic seq_issue_cread_invert;
  logic seq_issue_busy;
  logic seq_issue_last;

  logic [ROW_W-1:0] addr_issue_row;
  logic [COL_W-1:0] addr_issue_col;
  logic [ADDR_W-1:0] addr_issue_addr;
  logic [ROW_W-1:0] addr_issue_next_row;
  logic [COL_W-1:0] addr_issue_next_col;
  logic [ADDR_W-1:0] addr_issue_next_addr;

  gmb_bg_e bg_q;
  logic settings_unused;

  assign issue_seq_clear = run_clear || lane_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_q <= BG_SOLID;
    end else if (run_en && lane_start) begin
      bg_q <= settings.bg;
    end
  end

  gmb_sequencer #(
      .CFG(CFG)
  ) u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .run_en(run_en),
      .issue_seq_clear(issue_seq_clear),
      .issue_seq_start(lane_start),
      .issue_seq_prog(prog),
      .issue_seq_bg(settings.bg),
      .issue_seq_walk_passes(settings.walk_passes),
      .issue_seq_either_down(settings.either_down),
      .addr_seq_range_empty_next(addr_seq_range_empty_next),
      .addr_seq_elem_end(addr_seq_elem_end),
      .seq_addr_load(seq_addr_load),
      .seq_addr_load_down(seq_addr_load_down),
      .seq_addr_step(seq_addr_step),
      .seq_issue_valid(seq_issue_valid),
      .seq_issue_write(seq_issue_write),
      .seq_issue_invert(seq_issue_invert),
      .seq_issue_elem(seq_issue_elem),
      .seq_issue_op(seq_issue_op),
      .seq_issue_walk(seq_issue_walk),
      .seq_issue_cread(seq_issue_cread),
      .seq_issue_cread_invert(seq_issue_cread_invert),
      .seq_issue_busy(seq_issue_busy),
      .seq_issue_last(seq_issue_last)
  );

  gmb_addr_gen #(
      .CFG(CFG)
  ) u_addr_gen (
      .clk(clk),
      .rst_n(rst_n),
      .run_en(run_en),
      .issue_addr_setup(lane_start),
      .issue_addr_row_first(settings.row_first),
      .issue_addr_row_last(settings.row_last),
      .issue_addr_col_fast(settings.col_fast),
      .seq_addr_load(seq_addr_load),
      .seq_addr_load_down(seq_addr_load_down),
      .seq_addr_step(seq_addr_step),
      .addr_seq_range_empty_next(addr_seq_range_empty_next),
      .addr_seq_elem_end(addr_seq_elem_end),
      .addr_issue_row(addr_issue_row),
      .addr_issue_col(addr_issue_col),
      .addr_issue_addr(addr_issue_addr),
      .addr_issue_next_row(addr_issue_next_row),
      .addr_issue_next_col(addr_issue_next_col),
      .addr_issue_next_addr(addr_issue_next_addr)
  );

  always_comb begin
    issue_lane_op = '0;
    issue_lane_op.valid = seq_issue_valid;
    issue_lane_op.write = seq_issue_write;
    issue_lane_op.invert = seq_issue_invert;
    issue_lane_op.elem = seq_issue_elem;
    issue_lane_op.op = seq_issue_op;
    issue_lane_op.row = addr_issue_row;
    issue_lane_op.col = addr_issue_col;
    issue_lane_op.addr = addr_issue_addr;
    issue_lane_op.bg = bg_q;
    issue_lane_op.walk = seq_issue_walk;
    issue_lane_op.cread = seq_issue_valid && seq_issue_cread && !addr_seq_elem_end;
    issue_lane_op.cread_invert = seq_issue_cread_invert;
    issue_lane_op.next_row = addr_issue_next_row;
    issue_lane_op.next_col = addr_issue_next_col;
    issue_lane_op.next_addr = addr_issue_next_addr;
  end

  // the ecc mode acts on the data and the compare only
  assign settings_unused = ^settings.ecc;

  assign issue_lane_busy = seq_issue_busy;
  assign issue_lane_last = seq_issue_last;

endmodule
