module tb_fault_report
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_CTRLS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic powerup_run,
    input logic [NUM_CTRLS-1:0] log_write,
    input logic [NUM_CTRLS-1:0][MACRO_IDX_W-1:0] log_macro,
    input logic [NUM_CTRLS-1:0][ELEM_IDX_W-1:0] log_elem,
    input logic [NUM_CTRLS-1:0][ADDR_W-1:0] log_addr,
    input logic [NUM_CTRLS-1:0] online_valid,
    input logic [NUM_CTRLS-1:0][MACRO_IDX_W-1:0] online_macro,
    input logic [NUM_CTRLS-1:0][ELEM_IDX_W-1:0] online_elem,
    input logic [NUM_CTRLS-1:0][WIN_POS_W-1:0] online_where,
    input logic [NUM_CTRLS-1:0] record_valid,
    input logic [NUM_CTRLS-1:0][MACRO_IDX_W-1:0] record_macro,
    input logic [NUM_CTRLS-1:0][ADDR_W-1:0] record_addr,
    input logic [NUM_CTRLS-1:0] clear,
    input logic [CTRL_IDX_W-1:0] sel,
    output gmb_fault_rec_t rec,
    output logic [NUM_CTRLS-1:0] safety_error
);

  gmb_log_t [NUM_CTRLS-1:0] log_entry;
  gmb_fault_rec_t [NUM_CTRLS-1:0] online_rec;

  always_comb begin
    log_entry  = '0;
    online_rec = '0;
    for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
      log_entry[ctrl].macro = log_macro[ctrl];
      log_entry[ctrl].fail.elem = log_elem[ctrl];
      log_entry[ctrl].fail.addr = log_addr[ctrl];
      online_rec[ctrl].macro = online_macro[ctrl];
      online_rec[ctrl].elem = online_elem[ctrl];
      online_rec[ctrl].where = online_where[ctrl];
    end
  end

  gmb_fault_report #(
      .NUM_CTRLS(NUM_CTRLS)
  ) u_fault_report (
      .clk(clk),
      .rst_n(rst_n),
      .sched_fault_powerup_run(powerup_run),
      .ctrl_fault_log_write(log_write),
      .ctrl_fault_log_entry(log_entry),
      .online_fault_valid(online_valid),
      .online_fault_rec(online_rec),
      .record_fault_valid(record_valid),
      .record_fault_macro(record_macro),
      .record_fault_addr(record_addr),
      .access_fault_clear(clear),
      .access_fault_sel(sel),
      .fault_access_rec(rec),
      .fault_hub_safety_error(safety_error)
  );

endmodule
