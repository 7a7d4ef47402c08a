module gmb_repair_seg
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    input logic rst_n,
    input logic func_rst_n,

    input logic wrap_seg_shift,
    input logic wrap_seg_si,
    input logic wrap_seg_capture,
    input logic wrap_seg_update,
    input logic wrap_seg_update_all,
    input gmb_bira_t bira_seg_result,

    output logic seg_wrap_so,
    output logic seg_wrap_loaded,
    output gmb_repair_t seg_mem_repair
);

  assign seg_wrap_so = 1'b0;
  assign seg_wrap_loaded = 1'b1;
  assign seg_mem_repair = '0;

endmodule
