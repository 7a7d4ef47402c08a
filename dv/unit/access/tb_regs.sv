module tb_regs
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_CTRLS = CTRL_MAX,
    parameter bit SAFETY_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] valid,
    output logic [1:0] ready,
    input logic [1:0] write,
    input logic [1:0][REG_ADDR_W-1:0] addr,
    input logic [1:0][REG_DATA_W-1:0] wdata,
    output logic [1:0] rsp_valid,
    output logic rsp_error,
    output logic [REG_DATA_W-1:0] rsp_rdata,
    output logic start,
    input logic active,
    output gmb_ecc_mode_e run_ecc,
    output logic [CTRL_IDX_W-1:0] ecc_sel,
    output logic [CTRL_MAX-1:0] ecc_clear,
    input gmb_ecc_record_t ecc_record,
    input gmb_repair_view_t repair_view
);

  gmb_run_cmd_t regs_sched_cmd;
  gmb_run_status_t sched_regs_status;
  gmb_prog_wr_t regs_ctrl_prog_wr;
  logic [CTRL_IDX_W-1:0] regs_ctrl_prog_sel_ctrl;
  logic [PROG_IDX_W-1:0] regs_ctrl_prog_sel_index;
  logic [CTRL_MAX-1:0] regs_ctrl_log_pop;

  always_comb begin
    sched_regs_status = '0;
    sched_regs_status.active = active;
  end

  gmb_regs #(
      .NUM_MACROS(128),
      .NUM_CTRLS(NUM_CTRLS),
      .SAFETY_BUILD(SAFETY_BUILD),
      .HOSTS(2)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .host_regs_valid(valid),
      .regs_host_ready(ready),
      .host_regs_write(write),
      .host_regs_addr(addr),
      .host_regs_wdata(wdata),
      .host_regs_log_pop(2'b00),
      .host_regs_log_ctrl('0),
      .regs_host_rsp_valid(rsp_valid),
      .regs_host_rsp_error(rsp_error),
      .regs_host_rsp_rdata(rsp_rdata),
      .regs_sched_cmd(regs_sched_cmd),
      .sched_regs_status(sched_regs_status),
      .regs_ctrl_prog_wr(regs_ctrl_prog_wr),
      .regs_ctrl_prog_sel_ctrl(regs_ctrl_prog_sel_ctrl),
      .regs_ctrl_prog_sel_index(regs_ctrl_prog_sel_index),
      .ctrl_regs_prog_rdata('0),
      .regs_ctrl_log_pop(regs_ctrl_log_pop),
      .ctrl_regs_log_head('0),
      .hub_regs_repair_view(repair_view),
      .regs_hub_ecc_sel(ecc_sel),
      .regs_hub_ecc_clear(ecc_clear),
      .hub_regs_ecc(ecc_record)
  );

  assign start   = regs_sched_cmd.start;
  assign run_ecc = regs_sched_cmd.settings.ecc;

endmodule
