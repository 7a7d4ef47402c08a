module gmb_powerup
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = 16'hFFFF
) (
    input logic clk,
    input logic rst_n,
    input logic [CTRL_NUM-1:0] func_rst_n,

    input gmb_fuse_status_t fuse_powerup_status,
    input gmb_run_status_t sched_powerup_status,
    input logic sched_powerup_run,
    output gmb_run_cmd_t powerup_sched_cmd,
    output logic [NUM_MACROS-1:0] powerup_wrap_release,
    output gmb_safety_status_t powerup_hub_status
);

endmodule
