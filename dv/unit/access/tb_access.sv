module tb_access
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 20,
    parameter int unsigned NUM_CTRLS = CTRL_MAX,
    parameter int unsigned LOG_DEPTH = 8,
    parameter int unsigned LINK_STAGES = 2,
    parameter logic [BUDGET_W-1:0] BUDGET_RESET = 16'h0123
) (
    input  logic clk,
    input  logic rst_n,
    input  logic tck,
    input  logic tms,
    input  logic tdi,
    input  logic trst,
    output logic tdo,
    output logic tdo_en,

    // scheduler stand-in, driven by the test
    input logic status_active,
    input logic status_stopped,
    input logic status_aborted,
    input logic [31:0] status_cycles,
    input logic [CTRL_MAX-1:0] status_ctrl_busy,
    input logic [CTRL_MAX-1:0] status_ctrl_done,
    input logic [CTRL_MAX-1:0] status_ctrl_pass,
    input logic [MACRO_MAX-1:0] status_macro_done,
    input logic [MACRO_MAX-1:0] status_macro_fail,

    // log stand-in
    input logic log_push,
    input logic [CTRL_IDX_W-1:0] log_push_ctrl,
    input logic [$bits(gmb_log_t)-1:0] log_push_entry,

    // observed
    output logic [15:0] start_count,
    output logic [15:0] abort_count,
    output logic [15:0] prog_write_count,
    output logic [15:0] pop_count,
    output logic [$bits(gmb_run_cmd_t)-1:0] cmd,
    output logic [CTRL_MAX*8-1:0] log_levels
);

  localparam int unsigned STUB_DEPTH = 8;
  localparam int unsigned PROG_WORDS = PROG_ELEMS + 1;

  logic sys_rst_n;
  gmb_run_cmd_t access_sched_cmd;
  gmb_run_status_t sched_access_status;
  gmb_prog_wr_t access_ctrl_prog_wr;
  logic [CTRL_IDX_W-1:0] access_ctrl_prog_sel_ctrl;
  logic [PROG_IDX_W-1:0] access_ctrl_prog_sel_index;
  logic [PROG_WORD_W-1:0] ctrl_access_prog_rdata;
  logic [CTRL_MAX-1:0] access_ctrl_log_pop;
  gmb_log_head_t [CTRL_MAX-1:0] ctrl_access_log_head;

  gmb_reset_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_rst_n(sys_rst_n)
  );

  assign sched_access_status = '{
          active: status_active,
          stopped: status_stopped,
          aborted: status_aborted,
          cycles: status_cycles,
          ctrl_busy: status_ctrl_busy,
          ctrl_done: status_ctrl_done,
          ctrl_pass: status_ctrl_pass,
          macro_done: status_macro_done,
          macro_fail: status_macro_fail
      };

  gmb_access #(
      .NUM_MACROS(NUM_MACROS),
      .NUM_CTRLS(NUM_CTRLS),
      .LOG_DEPTH(LOG_DEPTH),
      .LINK_STAGES(LINK_STAGES),
      .BUDGET_RESET(BUDGET_RESET)
  ) u_access (
      .clk(clk),
      .rst_n(sys_rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .access_sched_cmd(access_sched_cmd),
      .sched_access_status(sched_access_status),
      .access_ctrl_prog_wr(access_ctrl_prog_wr),
      .access_ctrl_prog_sel_ctrl(access_ctrl_prog_sel_ctrl),
      .access_ctrl_prog_sel_index(access_ctrl_prog_sel_index),
      .ctrl_access_prog_rdata(ctrl_access_prog_rdata),
      .access_ctrl_log_pop(access_ctrl_log_pop),
      .ctrl_access_log_head(ctrl_access_log_head)
  );

  assign cmd = access_sched_cmd;

  // pulse counters
  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      start_count <= '0;
      abort_count <= '0;
      prog_write_count <= '0;
      pop_count <= '0;
    end else begin
      start_count <= start_count + 16'(access_sched_cmd.start);
      abort_count <= abort_count + 16'(access_sched_cmd.run_abort);
      prog_write_count <= prog_write_count + 16'(access_ctrl_prog_wr.valid);
      pop_count <= pop_count + 16'($countones(access_ctrl_log_pop));
    end
  end

  // program store stand-in, reset to March C-
  logic [CTRL_MAX-1:0][PROG_WORDS-1:0][PROG_WORD_W-1:0] store_q;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      for (int unsigned ctrl = 0; ctrl < CTRL_MAX; ctrl++) begin
        for (int unsigned index = 0; index < PROG_ELEMS; index++) begin
          store_q[ctrl][index] <= PROG_MARCH_CM.elems[index];
        end
        store_q[ctrl][PROG_ELEMS] <= PROG_WORD_W'(PROG_MARCH_CM.elem_count);
      end
    end else if (access_ctrl_prog_wr.valid && access_ctrl_prog_wr.index <= PROG_IDX_W'(PROG_ELEMS)) begin
      store_q[access_ctrl_prog_wr.ctrl][access_ctrl_prog_wr.index] <= access_ctrl_prog_wr.data;
    end
  end

  assign ctrl_access_prog_rdata = (access_ctrl_prog_sel_index <= PROG_IDX_W'(PROG_ELEMS))
      ? store_q[access_ctrl_prog_sel_ctrl][access_ctrl_prog_sel_index] : '0;

  // log stand-in: one FIFO per controller, head registered so it is current from the
  // second clk after a pop
  for (genvar ctrl = 0; ctrl < CTRL_MAX; ctrl++) begin : g_log
    gmb_log_t [STUB_DEPTH-1:0] fifo_q;
    logic [2:0] read_q;
    logic [2:0] write_q;
    logic [3:0] level_q;
    logic push;
    logic pop;

    assign push = log_push && (log_push_ctrl == CTRL_IDX_W'(ctrl)) && (level_q < 4'(STUB_DEPTH));
    assign pop  = access_ctrl_log_pop[ctrl];

    always_ff @(posedge clk or negedge sys_rst_n) begin
      if (!sys_rst_n) begin
        read_q <= '0;
        write_q <= '0;
        level_q <= '0;
        ctrl_access_log_head[ctrl] <= '0;
      end else begin
        if (push) begin
          fifo_q[write_q] <= gmb_log_t'(log_push_entry);
          write_q <= write_q + 1'b1;
        end
        if (pop) begin
          read_q <= read_q + 1'b1;
        end
        level_q <= level_q + 4'(push) - 4'(pop);
        ctrl_access_log_head[ctrl].valid <= (level_q != '0);
        ctrl_access_log_head[ctrl].level <= 8'(level_q);
        ctrl_access_log_head[ctrl].entry <= fifo_q[read_q];
      end
    end

    assign log_levels[ctrl*8+:8] = 8'(level_q);
  end

  // the tck request word crosses without a synchronizer, so the clk side may load it only
  // in the take under the synchronized request
  property bridge_word_held_p;
    @(posedge clk) disable iff (!sys_rst_n) !u_access.u_bridge.sys_take |=> $stable(
        u_access.u_bridge.sys_req_q
    );
  endproperty
  a_bridge_word_held :
  assert property (bridge_word_held_p);

endmodule
