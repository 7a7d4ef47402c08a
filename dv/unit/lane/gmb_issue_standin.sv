// behavioural stand-in for the lane unit test only: linear addressing, no scrambling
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

  gmb_issue_t ops[$];
  int unsigned position;
  int unsigned delay;
  logic active;

  function automatic void build();
    int unsigned rows;
    int unsigned cols;
    int unsigned first;
    int unsigned last;
    int unsigned passes;
    int unsigned count;
    int unsigned pos_count;
    int unsigned row;
    int unsigned col;
    int unsigned index;
    logic down;
    gmb_elem_t elem;
    gmb_issue_t op;
    ops.delete();
    rows = cfg_rows(CFG);
    cols = cfg_col_mux(CFG);
    first = settings.row_first;
    last = (settings.row_last > rows - 1) ? rows - 1 : settings.row_last;
    pos_count = (first > last) ? 0 : (last - first + 1) * cols;
    passes = 1;
    if (settings.bg == BG_WALK1 || settings.bg == BG_WALK0) begin
      passes = (settings.walk_passes == 0 || settings.walk_passes > CFG.width) ?
          CFG.width : settings.walk_passes;
    end
    for (int unsigned pass = 0; pass < passes; pass++) begin
      for (int unsigned elem_idx = 0; elem_idx < prog.elem_count; elem_idx++) begin
        elem = prog.elems[elem_idx];
        if (elem.dir == DIR_PAUSE) begin
          count = (elem.arg == 0) ? 1 : elem.arg;
          for (int unsigned cycle = 0; cycle < count; cycle++) begin
            ops.push_back('0);
          end
          continue;
        end
        down = (elem.dir == DIR_DOWN) || (elem.dir == DIR_EITHER && settings.either_down);
        for (int unsigned step = 0; step < pos_count; step++) begin
          index = down ? pos_count - 1 - step : step;
          if (settings.col_fast) begin
            row = first + index / cols;
            col = index % cols;
          end else begin
            row = first + index % (last - first + 1);
            col = index / (last - first + 1);
          end
          for (int unsigned op_idx = 0; op_idx < elem.op_count; op_idx++) begin
            op = '0;
            op.valid = 1'b1;
            op.write = elem.arg[2*op_idx+1];
            op.invert = elem.arg[2*op_idx];
            op.elem = ELEM_IDX_W'(elem_idx);
            op.op = OP_IDX_W'(op_idx);
            op.row = ROW_W'(row);
            op.col = COL_W'(col);
            op.addr = ADDR_W'(row * cols + col);
            op.bg = settings.bg;
            op.walk = WALK_W'(pass);
            ops.push_back(op);
          end
        end
      end
    end
  endfunction

  // the op list starts two run cycles after the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      delay <= 0;
      position <= 0;
    end else if (run_clear || lane_abort) begin
      active <= 1'b0;
    end else if (run_en) begin
      if (lane_start) begin
        build();
        active <= 1'b1;
        delay <= 1;
        position <= 0;
      end else if (active) begin
        if (delay != 0) begin
          delay <= delay - 1;
          if (ops.size() == 0) active <= 1'b0;
        end else if (position + 1 >= ops.size()) begin
          active <= 1'b0;
        end else begin
          position <= position + 1;
        end
      end
    end
  end

  assign issue_lane_op = (active && delay == 0 && position < ops.size()) ? ops[position] : '0;
  assign issue_lane_busy = active;
  assign issue_lane_last = active && ((delay == 0 && position + 1 >= ops.size()) ||
                                      (delay != 0 && ops.size() == 0));

endmodule
