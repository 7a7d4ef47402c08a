module gmb_fault_report_chk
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
    input gmb_fault_rec_t fault_access_rec,
    input logic [NUM_CTRLS-1:0] fault_hub_safety_error,
    input gmb_fault_rec_t [NUM_CTRLS-1:0] rec_q
);

  for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_ctrl
    logic powerup_fault;
    logic any_fault;
    logic taken;
    gmb_fault_rec_t expect_rec;
    logic taken_q;
    logic kept_q;
    logic emptied_q;
    gmb_fault_rec_t expect_q;
    gmb_fault_rec_t last_q;
    logic reset_seen_q;

    assign powerup_fault = sched_fault_powerup_run && ctrl_fault_log_write[ctrl];
    assign any_fault = powerup_fault || online_fault_valid[ctrl] || record_fault_valid[ctrl];
    assign taken = any_fault && (!rec_q[ctrl].valid || access_fault_clear[ctrl]);

    // causes of one cycle: power-up, then online, then the uncorrectable read, whose macro
    // the functional error record has already picked as the lowest of its cycle
    always_comb begin
      expect_rec = '0;
      expect_rec.valid = 1'b1;
      if (powerup_fault) begin
        expect_rec.cause = CAUSE_POWERUP;
        expect_rec.macro = ctrl_fault_log_entry[ctrl].macro;
        expect_rec.elem  = ctrl_fault_log_entry[ctrl].fail.elem;
        expect_rec.where = WIN_POS_W'(ctrl_fault_log_entry[ctrl].fail.addr);
      end else if (online_fault_valid[ctrl]) begin
        expect_rec.cause = CAUSE_ONLINE;
        expect_rec.macro = online_fault_rec[ctrl].macro;
        expect_rec.elem  = online_fault_rec[ctrl].elem;
        expect_rec.where = online_fault_rec[ctrl].where;
      end else begin
        expect_rec.cause = CAUSE_ECC;
        expect_rec.macro = record_fault_macro[ctrl];
        expect_rec.elem  = '0;
        expect_rec.where = WIN_POS_W'(record_fault_addr[ctrl]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q <= 1'b0;
        kept_q <= 1'b0;
        emptied_q <= 1'b0;
        expect_q <= '0;
        last_q <= '0;
        reset_seen_q <= 1'b0;
      end else begin
        taken_q <= taken;
        kept_q <= rec_q[ctrl].valid && !access_fault_clear[ctrl];
        emptied_q <= !any_fault && (!rec_q[ctrl].valid || access_fault_clear[ctrl]);
        expect_q <= expect_rec;
        last_q <= rec_q[ctrl];
        reset_seen_q <= 1'b1;
      end
    end

    // a new fault goes into an empty record, or into one cleared in its cycle
    fault_recorded :
    assert property (@(posedge clk) disable iff (!rst_n) taken_q |-> rec_q[ctrl] == expect_q)
    else $error("fault of controller %0d recorded as %h, expected %h", ctrl, rec_q[ctrl], expect_q);

    first_fault_kept :
    assert property (@(posedge clk) disable iff (!rst_n) kept_q |-> rec_q[ctrl] == last_q)
    else $error("fault record of controller %0d changed without a clear", ctrl);

    empty_without_fault :
    assert property (@(posedge clk) disable iff (!rst_n) emptied_q |-> rec_q[ctrl] == '0)
    else $error("fault record of controller %0d not empty after a clear or without a fault", ctrl);

    empty_after_reset :
    assert property (@(posedge clk) disable iff (!rst_n) !reset_seen_q |-> rec_q[ctrl] == '0)
    else $error("fault record of controller %0d not empty after rst_n", ctrl);

    valid_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_q[ctrl].valid |-> rec_q[ctrl].cause inside {CAUSE_POWERUP, CAUSE_ONLINE, CAUSE_ECC});

    safety_error_is_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        fault_hub_safety_error[ctrl] == rec_q[ctrl].valid);
  end

  selected_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_access_rec == ((int'(access_fault_sel) < NUM_CTRLS) ? rec_q[access_fault_sel] : '0));

endmodule

bind gmb_fault_report gmb_fault_report_chk #(
    .NUM_CTRLS(NUM_CTRLS)
) u_fault_report_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_fault_powerup_run(sched_fault_powerup_run),
    .ctrl_fault_log_write(ctrl_fault_log_write),
    .ctrl_fault_log_entry(ctrl_fault_log_entry),
    .online_fault_valid(online_fault_valid),
    .online_fault_rec(online_fault_rec),
    .record_fault_valid(record_fault_valid),
    .record_fault_macro(record_fault_macro),
    .record_fault_addr(record_fault_addr),
    .access_fault_clear(access_fault_clear),
    .access_fault_sel(access_fault_sel),
    .fault_access_rec(fault_access_rec),
    .fault_hub_safety_error(fault_hub_safety_error),
    .rec_q(rec_q)
);
