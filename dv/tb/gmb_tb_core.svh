// Body shared by the production and safety benches, whose tops both hold gmb_core. The
// bench declares MACRO_CFG and names its design instance u_dut.

// macro side
logic [NUM_MACROS-1:0] mem_ce;
logic [NUM_MACROS-1:0] mem_we;
logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_addr;
logic [NUM_MACROS-1:0][DATA_W-1:0] mem_wdata;
logic [NUM_MACROS-1:0][DATA_W-1:0] mem_mask;
logic [NUM_MACROS-1:0] mem_re;
logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_raddr;
logic [NUM_MACROS-1:0][DATA_W-1:0] mem_rdata;
logic [NUM_MACROS-1:0][SPARE_MAX-1:0] mem_spare_row_en;
logic [NUM_MACROS-1:0][SPARE_MAX-1:0][ROW_W-1:0] mem_spare_row_addr;
logic [NUM_MACROS-1:0][SPARE_MAX-1:0] mem_spare_col_en;
logic [NUM_MACROS-1:0][SPARE_MAX-1:0][BIT_IDX_W-1:0] mem_spare_col_addr;

`include "gmb_tb_sram.svh"

// The reset tests cut a register access while its own request is high, which no port
// shows: the bridge is busy with the access, no longer holds it queued and has not yet
// copied its response.
logic tb_reg_in_flight;

assign tb_reg_in_flight = u_dut.u_core.u_hub.u_access.u_bridge.bridge_tdr_reg_busy &&
    !u_dut.u_core.u_hub.u_access.u_bridge.tck_reg_pending_q &&
    !u_dut.u_core.u_hub.u_access.u_bridge.tck_done;
