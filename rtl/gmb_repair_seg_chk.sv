module gmb_repair_seg_chk
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    input logic func_rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic wrap_seg_shift,
    input logic wrap_seg_capture,
    input logic wrap_seg_update,
    input logic wrap_seg_update_all,
    input logic seg_wrap_loaded,
    input gmb_repair_t seg_mem_repair
);

  logic update_take;

  assign update_take = wrap_seg_update_all || (wrap_seg_update && !seg_wrap_loaded);

  // the repair outputs move only with an update of this segment or its own reset
  repair_only_on_update :
  assert property (@(posedge clk) disable iff (!func_rst_n) $changed(
      seg_mem_repair
  ) |-> $past(
      update_take
  ));

  shift_keeps_repair :
  assert property (@(posedge clk) disable iff (!func_rst_n)
      (wrap_seg_shift || wrap_seg_capture) && !wrap_seg_update && !wrap_seg_update_all |=>
      $stable(
      seg_mem_repair
  ));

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

  one_chain_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wrap_seg_shift, wrap_seg_capture, wrap_seg_update || wrap_seg_update_all}
  ));

endmodule
