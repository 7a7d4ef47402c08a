module gmb_powerup_chk
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter int unsigned NUM_CTRLS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1,
    parameter bit SAFETY = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CTRLS-1:0] due,
    input logic powerup_run,
    input logic [NUM_MACROS-1:0] release_sent,
    input logic [NUM_MACROS-1:0] func_stall
);

  // a release leaves the hub up to one cycle after the run ends and crosses the link
  localparam int unsigned RELEASE_LATE = LINK_STAGES + 3;

  logic [RELEASE_LATE-1:0] run_seen_q;
  logic run_recent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_seen_q <= '0;
    end else begin
      run_seen_q <= {run_seen_q[RELEASE_LATE-2:0], powerup_run};
    end
  end

  assign run_recent = powerup_run || (run_seen_q != '0);

  // a release is sent only during a power-up run, or up to two cycles after it
  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    localparam int unsigned CTRL = int'(MACRO_CFG[macro].ctrl);

    if (SAFETY && MACRO_CFG[macro].powerup) begin : g_hold
      held_while_due :
      assert property (@(posedge clk) disable iff (!rst_n)
          (due[CTRL] && !run_recent) |-> func_stall[macro]);

      release_in_run :
      assert property (@(posedge clk) disable iff (!rst_n)
          release_sent[macro] |-> (powerup_run || (run_seen_q[1:0] != '0)));
    end else begin : g_no_hold
      no_release :
      assert property (@(posedge clk) disable iff (!rst_n) !release_sent[macro]);
    end
  end

  if (!SAFETY) begin : g_production
    never_due :
    assert property (@(posedge clk) disable iff (!rst_n) (due == '0) && !powerup_run);
  end

endmodule
