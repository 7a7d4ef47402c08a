module gmb_fault_report
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0
) (
    input logic clk,
    input logic rst_n,

    input logic sched_fault_powerup_run,
    input logic [CTRL_NUM-1:0] ctrl_fault_log_write,
    input gmb_log_t [CTRL_NUM-1:0] ctrl_fault_log_entry,
    input logic [CTRL_NUM-1:0] online_fault_valid,
    input gmb_fault_rec_t [CTRL_NUM-1:0] online_fault_rec,

    input logic [CTRL_NUM-1:0] access_fault_clear,
    input logic [CTRL_IDX_W-1:0] access_fault_sel,
    output gmb_fault_rec_t fault_access_rec,
    output logic [CTRL_NUM-1:0] fault_hub_safety_error
);

endmodule
