module gmb_lane
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned LINK_STAGES = 3
) (
    input logic clk,
    input logic rst_n,

    input gmb_run_ctl_t wrap_lane_issue_run,
    input logic wrap_lane_start,
    input gmb_run_ctl_t wrap_lane_compare_run,
    input gmb_run_ctl_t wrap_lane_fifo_run,
    input gmb_prog_t wrap_lane_prog,
    input gmb_settings_t wrap_lane_settings,
    input logic [STAMP_W-1:0] wrap_lane_run_count,
    output logic lane_wrap_last,

    output logic lane_collar_ce,
    output logic lane_collar_we,
    output logic [ADDR_W-1:0] lane_collar_addr,
    output logic [DATA_W-1:0] lane_collar_wdata,
    output logic [DATA_W-1:0] lane_collar_inject,
    output logic lane_collar_re,
    output logic [ADDR_W-1:0] lane_collar_raddr,
    output logic lane_collar_pop,
    input logic [DATA_W-1:0] collar_lane_rdata,
    input logic [SYND_W-1:0] collar_lane_syndrome,
    input gmb_ecc_class_e collar_lane_class,

    output logic lane_wrap_push,
    output gmb_fail_t lane_wrap_push_entry,
    input logic wrap_lane_fail_pop,
    output gmb_fail_t lane_wrap_fail_head,
    output logic lane_wrap_fifo_empty,
    output logic lane_wrap_fifo_low
);

  // The stop margin covers every push that can still happen once fifo_low is set, up to
  // the cycle in which the run clock of the lane stops. One more entry lets a single fail
  // wait for its credit without stopping the run.
  localparam int unsigned FIFO_MARGIN = fail_stop_latency(LINK_STAGES) + 1;
  localparam int unsigned FIFO_DEPTH = FIFO_MARGIN + 2;
  localparam bit ECC = cfg_ecc(CFG);
  localparam int unsigned WIDTH = (CFG.width == '0) ? 1 : int'(CFG.width);

  gmb_issue_t issue_lane_op;
  logic issue_lane_busy;
  logic issue_lane_last;
  logic [DATA_W-1:0] write_data;
  gmb_ecc_mode_e ecc_mode;
  logic ecc_coded;
  logic wrap_lane_run_en;
  logic lane_flush;
  logic compare_flush;
  logic compare_fifo_push;
  gmb_fail_t compare_fifo_entry;
  logic busy_unused;

  assign wrap_lane_run_en = wrap_lane_fifo_run.run_en;
  assign lane_flush = wrap_lane_fifo_run.run_clear | wrap_lane_fifo_run.run_abort;
  assign compare_flush = wrap_lane_compare_run.run_clear | wrap_lane_compare_run.run_abort;

  // issue
  gmb_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .run_en(wrap_lane_issue_run.run_en),
      .run_clear(wrap_lane_issue_run.run_clear),
      .lane_start(wrap_lane_start),
      .lane_abort(wrap_lane_issue_run.run_abort),
      .prog(wrap_lane_prog),
      .settings(wrap_lane_settings),
      .issue_lane_op(issue_lane_op),
      .issue_lane_busy(issue_lane_busy),
      .issue_lane_last(issue_lane_last)
  );

  assign lane_wrap_last = issue_lane_last;
  assign busy_unused = issue_lane_busy;

  // ecc mode of the run, raw for an entry without ecc
  assign ecc_mode = ECC ? wrap_lane_settings.ecc : ECC_RAW;
  assign ecc_coded = ecc_mode != ECC_RAW;

  // write data
  gmb_data_gen #(
      .CFG(CFG)
  ) u_write_data (
      .data_row(issue_lane_op.row),
      .data_col(issue_lane_op.col),
      .data_bg(issue_lane_op.bg),
      .data_walk(issue_lane_op.walk),
      .data_invert(issue_lane_op.invert),
      .data_coded(ecc_coded),
      .data_word(write_data)
  );

  // Injected raw bits: p and, in double injection, (p + 1) mod W, where p is the walking
  // position of the pass. The second bit is the first one rotated within W bits.
  if (ECC) begin : g_inject
    logic [WIDTH-1:0] inject_first;
    logic [WIDTH-1:0] inject_second;

    for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_first
      assign inject_first[bit_index] = issue_lane_op.walk == WALK_W'(bit_index);
    end

    if (WIDTH > 1) begin : g_rotate
      assign inject_second = {inject_first[WIDTH-2:0], inject_first[WIDTH-1]};
    end else begin : g_single
      assign inject_second = inject_first;
    end

    always_comb begin
      case (ecc_mode)
        ECC_INJECT1: lane_collar_inject = DATA_W'(inject_first);
        ECC_INJECT2: lane_collar_inject = DATA_W'(inject_first | inject_second);
        default: lane_collar_inject = '0;
      endcase
    end
  end else begin : g_no_inject
    assign lane_collar_inject = '0;
  end

  assign lane_collar_ce = wrap_lane_issue_run.run_en & issue_lane_op.valid &
      !wrap_lane_issue_run.run_abort;
  assign lane_collar_we = issue_lane_op.write;
  assign lane_collar_addr = issue_lane_op.addr;
  assign lane_collar_wdata = write_data;
  assign lane_collar_re = wrap_lane_issue_run.run_en & issue_lane_op.cread &
      !wrap_lane_issue_run.run_abort;
  assign lane_collar_raddr = issue_lane_op.next_addr;

  // compare
  gmb_compare #(
      .CFG(CFG)
  ) u_compare (
      .clk(clk),
      .rst_n(rst_n),
      .wrap_compare_run_en(wrap_lane_compare_run.run_en),
      .wrap_compare_flush(compare_flush),
      .wrap_compare_run_count(wrap_lane_run_count),
      .issue_compare_op(issue_lane_op),
      .wrap_compare_ecc_mode(ecc_mode),
      .compare_collar_pop(lane_collar_pop),
      .collar_compare_rdata(collar_lane_rdata),
      .collar_compare_syndrome(collar_lane_syndrome),
      .collar_compare_class(collar_lane_class),
      .compare_fifo_push(compare_fifo_push),
      .compare_fifo_entry(compare_fifo_entry)
  );

  // fail fifo
  gmb_fail_fifo #(
      .CFG(CFG),
      .DEPTH(FIFO_DEPTH),
      .LOW_MARGIN(FIFO_MARGIN)
  ) u_fail_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .lane_fifo_flush(lane_flush),
      .lane_fifo_run_en(wrap_lane_run_en),
      .compare_fifo_push(compare_fifo_push),
      .compare_fifo_entry(compare_fifo_entry),
      .wrap_fifo_pop(wrap_lane_fail_pop),
      .fifo_wrap_head(lane_wrap_fail_head),
      .fifo_wrap_empty(lane_wrap_fifo_empty),
      .fifo_wrap_low(lane_wrap_fifo_low)
  );

  assign lane_wrap_push = compare_fifo_push & wrap_lane_run_en;
  assign lane_wrap_push_entry = compare_fifo_entry;

endmodule
