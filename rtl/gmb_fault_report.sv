module gmb_fault_report
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_CTRLS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic sched_fault_powerup_run,
    input logic [NUM_CTRLS-1:0] ctrl_fault_log_write,
    input gmb_log_t [NUM_CTRLS-1:0] ctrl_fault_log_entry,
    input logic [NUM_CTRLS-1:0] online_fault_valid,
    input gmb_fault_rec_t [NUM_CTRLS-1:0] online_fault_rec,
    input logic [NUM_CTRLS-1:0] record_fault_valid,
    input logic [NUM_CTRLS-1:0][MACRO_IDX_W-1:0] record_fault_macro,
    input logic [NUM_CTRLS-1:0][ADDR_W-1:0] record_fault_addr,

    input logic [NUM_CTRLS-1:0] access_fault_clear,
    input logic [CTRL_IDX_W-1:0] access_fault_sel,
    output gmb_fault_rec_t fault_access_rec,
    output logic [NUM_CTRLS-1:0] fault_hub_safety_error
);

  gmb_fault_rec_t [NUM_CTRLS-1:0] rec_q;
  gmb_fault_rec_t [NUM_CTRLS-1:0] fault;
  logic [NUM_CTRLS-1:0] fault_valid;
  logic [NUM_CTRLS-1:0] rec_valid;
  logic [NUM_CTRLS-1:0] record;

  // A power-up fail is the controller's log write during a power-up run. Faults of one cycle
  // are taken in cause order: power-up, online, then an uncorrectable functional read.
  always_comb begin
    for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
      fault_valid[ctrl] = (sched_fault_powerup_run && ctrl_fault_log_write[ctrl]) ||
          online_fault_valid[ctrl] || record_fault_valid[ctrl];
      if (sched_fault_powerup_run && ctrl_fault_log_write[ctrl]) begin
        fault[ctrl] = '{
            valid: 1'b1,
            cause: CAUSE_POWERUP,
            macro: ctrl_fault_log_entry[ctrl].macro,
            elem: ctrl_fault_log_entry[ctrl].fail.elem,
            where: WIN_POS_W'(ctrl_fault_log_entry[ctrl].fail.addr)
        };
      end else if (online_fault_valid[ctrl]) begin
        fault[ctrl] = online_fault_rec[ctrl];
        fault[ctrl].valid = 1'b1;
        fault[ctrl].cause = CAUSE_ONLINE;
      end else begin
        fault[ctrl] = '{
            valid: 1'b1,
            cause: CAUSE_ECC,
            macro: record_fault_macro[ctrl],
            elem: '0,
            where: WIN_POS_W'(record_fault_addr[ctrl])
        };
      end
    end
  end

  // the first fault since the last clear is kept; a clear in the cycle of a new fault
  // leaves the new one
  always_comb begin
    for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
      rec_valid[ctrl] = rec_q[ctrl].valid;
    end
  end

  assign record = fault_valid & (~rec_valid | access_fault_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q <= '0;
    end else begin
      for (int unsigned ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin
        if (record[ctrl]) begin
          rec_q[ctrl] <= fault[ctrl];
        end else if (access_fault_clear[ctrl]) begin
          rec_q[ctrl] <= '0;
        end
      end
    end
  end

  assign fault_access_rec = (int'(access_fault_sel) < NUM_CTRLS) ? rec_q[access_fault_sel] : '0;
  assign fault_hub_safety_error = rec_valid;

endmodule
