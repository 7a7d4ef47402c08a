module gmb_repair_seg_chk
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    input logic func_rst_n,
    input logic win_rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic wrap_seg_hold,
    input logic wrap_seg_shift,
    input logic wrap_seg_capture,
    input logic wrap_seg_update,
    input logic wrap_seg_update_all,
    input gmb_bira_t bira_seg_result,
    input gmb_repair_t wanted,
    input gmb_repair_t repair_q,
    input logic seg_wrap_loaded,
    input gmb_repair_t seg_mem_repair
);

  logic update_take;
  logic soft_kept_q;

  assign update_take = wrap_seg_update_all || (wrap_seg_update && !seg_wrap_loaded);

  // the repair outputs move only with an update of this segment, its own reset or the
  // release of a window's hold
  repair_only_on_update :
  assert property (@(posedge clk) disable iff (!func_rst_n) $changed(
      seg_mem_repair
  ) |-> ($past(
      update_take
  ) && !wrap_seg_hold) || $fell(
      wrap_seg_hold
  ));

  shift_keeps_repair :
  assert property (@(posedge clk) disable iff (!func_rst_n)
      (wrap_seg_shift || wrap_seg_capture) && !wrap_seg_update && !wrap_seg_update_all |=>
      $stable(
      seg_mem_repair
  ) || $fell(
      wrap_seg_hold
  ));

  // Window hold. The outputs keep the value of the cycle before the rise until the hold
  // falls, through func_rst_n, updates and shifts alike, and follow the update stage
  // otherwise.
  hold_rise_keeps_repair :
  assert property (@(posedge clk) disable iff (!win_rst_n)
      !wrap_seg_hold ##1 wrap_seg_hold |-> $stable(
      seg_mem_repair
  ))
  else $error("repair outputs moved as the window's hold rose");

  hold_keeps_repair :
  assert property (@(posedge clk) disable iff (!win_rst_n)
      wrap_seg_hold ##1 wrap_seg_hold |-> $stable(
      seg_mem_repair
  ))
  else $error("repair outputs moved while the window's hold stayed on");

  repair_from_update_stage :
  assert property (@(posedge clk) disable iff (!win_rst_n)
      !wrap_seg_hold |-> seg_mem_repair == repair_q)
  else $error("repair outputs not the update stage without the window's hold");

  loaded_only_on_update :
  assert property (@(posedge clk) disable iff (!func_rst_n) $rose(
      seg_wrap_loaded
  ) |-> $past(
      wrap_seg_update || wrap_seg_update_all
  ));

  // slots the macro does not have
  for (genvar slot = 0; slot < SPARE_MAX; slot++) begin : g_slot
    if (slot >= int'(CFG.spare_rows)) begin : g_no_row
      absent_row_low :
      assert property (@(posedge clk) disable iff (!func_rst_n)
          !seg_mem_repair.row_en[slot] && (seg_mem_repair.row_addr[slot] == '0));
    end
    if (slot >= int'(CFG.spare_cols)) begin : g_no_col
      absent_col_low :
      assert property (@(posedge clk) disable iff (!func_rst_n)
          !seg_mem_repair.col_en[slot] && (seg_mem_repair.col_addr[slot] == '0));
    end
  end

  // A result that is not analysed adds no spare to the image that a capture takes, for a
  // program as for a soft repair, and a soft repair (a capture, then an update with no shift
  // between) leaves the update stage as it is.
  not_analysed_image_kept :
  assert property (@(posedge clk) disable iff (!func_rst_n)
      wrap_seg_capture && bira_seg_result.not_analysed |-> wanted == repair_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_kept_q <= 1'b0;
    end else if (wrap_seg_capture) begin
      soft_kept_q <= bira_seg_result.not_analysed && func_rst_n;
    end else if (wrap_seg_shift || wrap_seg_update || wrap_seg_update_all || !func_rst_n) begin
      soft_kept_q <= 1'b0;
    end
  end

  not_analysed_soft_repair_kept :
  assert property (@(posedge clk) disable iff (!func_rst_n)
      wrap_seg_update_all && soft_kept_q |=> $stable(
      repair_q
  ));

  one_chain_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wrap_seg_shift, wrap_seg_capture, wrap_seg_update || wrap_seg_update_all}
  ));

endmodule
