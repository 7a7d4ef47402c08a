module gmb_fuse_ctrl_chk
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic busy,
    input logic fuse_rd_req,
    input logic [FUSE_ADDR_W-1:0] fuse_rd_addr,
    input logic fuse_rd_ack,
    input logic fuse_pgm_req,
    input logic [FUSE_ADDR_W-1:0] fuse_pgm_addr,
    input logic [FUSE_BIT_W-1:0] fuse_pgm_bit,
    input logic fuse_pgm_ack,
    input logic [NUM_MACROS-1:0] fuse_wrap_shift,
    input logic [NUM_MACROS-1:0] fuse_wrap_capture,
    input logic [NUM_MACROS-1:0] fuse_wrap_update,
    input logic [NUM_MACROS-1:0] fuse_wrap_update_all,
    input logic record_col,
    input logic record_col_table
);

  localparam int unsigned STEP = 2 * LINK_STAGES + 3;
  localparam int unsigned GAP_W = $clog2(STEP + 1);

  function automatic logic [NUM_MACROS-1:0] segment_mask();
    logic [NUM_MACROS-1:0] mask = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      mask[macro] = (MACRO_CFG[macro].spare_rows != '0) || (MACRO_CFG[macro].spare_cols != '0);
    end
    return mask;
  endfunction

  localparam logic [NUM_MACROS-1:0] SEGMENTS = segment_mask();

  logic step;
  logic [GAP_W-1:0] gap_q;

  assign step = (|fuse_wrap_shift) || (|fuse_wrap_capture);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= GAP_W'(STEP);
    end else if (step) begin
      gap_q <= '0;
    end else if (gap_q != GAP_W'(STEP)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // eFuse requests
  read_held_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      fuse_rd_req && !fuse_rd_ack |=> fuse_rd_req && $stable(
      fuse_rd_addr
  ));

  program_held_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_pgm_req && !fuse_pgm_ack |=>
      fuse_pgm_req && $stable(
      fuse_pgm_addr
  ) && $stable(
      fuse_pgm_bit
  ));

  read_falls_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_rd_req && fuse_rd_ack |=> !fuse_rd_req);

  program_falls_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      fuse_pgm_req && fuse_pgm_ack |=> !fuse_pgm_req);

  one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(fuse_rd_req && fuse_pgm_req));

  request_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (fuse_rd_req || fuse_pgm_req) |-> busy);

  // chain strobes
  strobes_reach_every_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((fuse_wrap_shift == '0) || (fuse_wrap_shift == SEGMENTS)) &&
      ((fuse_wrap_capture == '0) || (fuse_wrap_capture == SEGMENTS)) &&
      (((fuse_wrap_update | fuse_wrap_update_all) & ~SEGMENTS) == '0));

  steps_paced :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> (gap_q >= GAP_W'(STEP - 1)));

  // the registered column flag of the record under work
  record_col_current :
  assert property (@(posedge clk) disable iff (!rst_n) record_col == record_col_table);

  update_apart_from_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(fuse_wrap_update | fuse_wrap_update_all)) |-> !step);

endmodule
