module gmb_online
  import gmb_pkg::*;
#(
    parameter int unsigned CTRL_INDEX = 0,
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic win_rst_n,

    input gmb_online_cfg_t access_online_cfg,
    input logic sched_online_active,
    output logic online_sched_busy,

    output logic [NUM_MACROS-1:0] online_win_req,
    input logic [NUM_MACROS-1:0] win_gnt,
    output gmb_win_down_t online_hub_win,
    output logic [MACRO_IDX_W-1:0] online_hub_win_macro,
    input gmb_win_up_t [NUM_MACROS-1:0] wrap_online_win,

    output logic online_fault_valid,
    output gmb_fault_rec_t online_fault_rec,
    output gmb_online_status_t online_access_status
);

endmodule
