module gmb_tb_gate_reset;

  timeunit 1ps; timeprecision 1ps;

  import gmb_pkg::*;

  localparam int unsigned NUM_MACROS = 5;
  localparam int unsigned NUM_CTRLS = 1;
  localparam int unsigned FUNC_ADDR_W = 11;
  localparam int unsigned FUNC_DATA_W = 62;
  localparam int unsigned CLK_LOW_PS = 1176;
  localparam int unsigned CLK_HIGH_PS = 1177;
  localparam int unsigned TCK_HALF_PS = 10000;
  localparam int unsigned RESET_CYCLES = 32;
  localparam int unsigned RUN_CYCLES_DEFAULT = 4000;
  localparam int unsigned ERROR_LIMIT = 10;

  logic clk;
  logic rst_n;
  logic [NUM_CTRLS-1:0] func_rst_n;
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic tdo_en;
  logic PSEL;
  logic PENABLE;
  logic PWRITE;
  logic [REG_ADDR_W-1:0] PADDR;
  logic [REG_DATA_W-1:0] PWDATA;
  logic [3:0] PSTRB;
  logic [2:0] PPROT;
  logic PREADY;
  logic [REG_DATA_W-1:0] PRDATA;
  logic PSLVERR;
  logic fuse_rd_req;
  logic [FUSE_ADDR_W-1:0] fuse_rd_addr;
  logic fuse_rd_ack;
  logic [FUSE_DATA_W-1:0] fuse_rd_data;
  logic fuse_pgm_req;
  logic [FUSE_ADDR_W-1:0] fuse_pgm_addr;
  logic [FUSE_BIT_W-1:0] fuse_pgm_bit;
  logic fuse_pgm_ack;
  logic [NUM_CTRLS-1:0] ctrl_done;
  logic [NUM_CTRLS-1:0] ctrl_pass;
  logic [NUM_CTRLS-1:0] safety_error;
  logic [NUM_MACROS-1:0] func_ce;
  logic [NUM_MACROS-1:0] func_we;
  logic [NUM_MACROS-1:0][FUNC_ADDR_W-1:0] func_addr;
  logic [NUM_MACROS-1:0][FUNC_DATA_W-1:0] func_wdata;
  logic [NUM_MACROS-1:0] func_re;
  logic [NUM_MACROS-1:0][FUNC_ADDR_W-1:0] func_raddr;
  logic [NUM_MACROS-1:0][FUNC_DATA_W-1:0] func_rdata;
  logic [NUM_MACROS-1:0] func_stall;
  logic [NUM_MACROS-1:0] func_ecc_corrected;
  logic [NUM_MACROS-1:0] func_ecc_uncorrectable;
  logic [NUM_MACROS-1:0] win_req;
  logic [NUM_MACROS-1:0] win_gnt;

  gmb_top_layout u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .PSEL(PSEL),
      .PENABLE(PENABLE),
      .PWRITE(PWRITE),
      .PADDR(PADDR),
      .PWDATA(PWDATA),
      .PSTRB(PSTRB),
      .PPROT(PPROT),
      .PREADY(PREADY),
      .PRDATA(PRDATA),
      .PSLVERR(PSLVERR),
      .fuse_rd_req(fuse_rd_req),
      .fuse_rd_addr(fuse_rd_addr),
      .fuse_rd_ack(fuse_rd_ack),
      .fuse_rd_data(fuse_rd_data),
      .fuse_pgm_req(fuse_pgm_req),
      .fuse_pgm_addr(fuse_pgm_addr),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_pgm_ack(fuse_pgm_ack),
      .ctrl_done(ctrl_done),
      .ctrl_pass(ctrl_pass),
      .safety_error(safety_error),
      .func_ce(func_ce),
      .func_we(func_we),
      .func_addr(func_addr),
      .func_wdata(func_wdata),
      .func_re(func_re),
      .func_raddr(func_raddr),
      .func_rdata(func_rdata),
      .func_stall(func_stall),
      .func_ecc_corrected(func_ecc_corrected),
      .func_ecc_uncorrectable(func_ecc_uncorrectable),
      .win_req(win_req),
      .win_gnt(win_gnt)
  );

  gmb_efuse_model u_efuse (
      .clk(clk),
      .rst_n(rst_n),
      .check_en(1'b1),
      .rd_req(fuse_rd_req),
      .rd_addr(fuse_rd_addr),
      .rd_ack(fuse_rd_ack),
      .rd_data(fuse_rd_data),
      .pgm_req(fuse_pgm_req),
      .pgm_addr(fuse_pgm_addr),
      .pgm_bit(fuse_pgm_bit),
      .pgm_ack(fuse_pgm_ack),
      .fault_we(1'b0),
      .fault_addr('0),
      .fault_no_pgm('0),
      .fault_read_one('0),
      .bd_we(1'b0),
      .bd_clear(1'b0),
      .bd_addr('0),
      .bd_wdata('0),
      .bd_rdata(),
      .rd_count(),
      .pgm_count()
  );

  // clocks
  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_LOW_PS) clk = 1'b1;
      #(CLK_HIGH_PS) clk = 1'b0;
    end
  end

  initial begin
    tck = 1'b0;
    forever #(TCK_HALF_PS) tck = ~tck;
  end

  // outputs that must be known from the release of reset on
  typedef struct packed {
    logic tdo_en;
    logic pready;
    logic pslverr;
    logic fuse_rd_req;
    logic fuse_pgm_req;
    logic [NUM_CTRLS-1:0] ctrl_done;
    logic [NUM_CTRLS-1:0] ctrl_pass;
    logic [NUM_CTRLS-1:0] safety_error;
    logic [NUM_MACROS-1:0] func_stall;
    logic [NUM_MACROS-1:0] func_ecc_corrected;
    logic [NUM_MACROS-1:0] func_ecc_uncorrectable;
    logic [NUM_MACROS-1:0] win_req;
  } control_t;

  control_t control;

  assign control = '{
          tdo_en: tdo_en,
          pready: PREADY,
          pslverr: PSLVERR,
          fuse_rd_req: fuse_rd_req,
          fuse_pgm_req: fuse_pgm_req,
          ctrl_done: ctrl_done,
          ctrl_pass: ctrl_pass,
          safety_error: safety_error,
          func_stall: func_stall,
          func_ecc_corrected: func_ecc_corrected,
          func_ecc_uncorrectable: func_ecc_uncorrectable,
          win_req: win_req
      };

  task automatic report_unknown(input int unsigned cycle);
    $error(
        "cycle %0d after reset: unknown control output: tdo_en %b PREADY %b PSLVERR %b fuse_rd_req %b fuse_pgm_req %b ctrl_done %b ctrl_pass %b safety_error %b func_stall %b func_ecc_corrected %b func_ecc_uncorrectable %b win_req %b",
        cycle, tdo_en, PREADY, PSLVERR, fuse_rd_req, fuse_pgm_req, ctrl_done, ctrl_pass,
        safety_error, func_stall, func_ecc_corrected, func_ecc_uncorrectable, win_req);
  endtask

  int unsigned run_cycles;
  int unsigned errors;
  int unsigned done_cycle;

  initial begin
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = RUN_CYCLES_DEFAULT;
    end
    errors = 0;
    done_cycle = 0;

    // every input known, every reset asserted
    rst_n = 1'b0;
    func_rst_n = '0;
    trst_n = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    PSEL = 1'b0;
    PENABLE = 1'b0;
    PWRITE = 1'b0;
    PADDR = '0;
    PWDATA = '0;
    PSTRB = '0;
    PPROT = '0;
    func_ce = '0;
    func_we = '0;
    func_addr = '0;
    func_wdata = '0;
    func_re = '0;
    func_raddr = '0;
    win_gnt = '0;

    repeat (RESET_CYCLES) @(negedge clk);
    @(negedge tck);
    @(negedge clk);
    rst_n = 1'b1;
    func_rst_n = '1;
    trst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < run_cycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        errors++;
        if (errors <= ERROR_LIMIT) begin
          report_unknown(cycle);
        end
      end
      if (done_cycle == 0 && ctrl_done[0] === 1'b1) begin
        done_cycle = cycle;
      end
    end

    $display("gate reset: %0d cycles after reset, %0d with an unknown control output", run_cycles,
             errors);
    $display("gate reset: ctrl_done[0] first high in cycle %0d (0: never), ctrl_pass %b",
             done_cycle, ctrl_pass);
    if ($isunknown({tdo, PRDATA, fuse_rd_addr, fuse_pgm_addr, fuse_pgm_bit})) begin
      $display(
          "gate reset: unknown data output: tdo %b PRDATA %h fuse_rd_addr %h fuse_pgm_addr %h fuse_pgm_bit %h",
          tdo, PRDATA, fuse_rd_addr, fuse_pgm_addr, fuse_pgm_bit);
    end
    if (errors == 0) begin
      $display("gate reset: PASS");
    end else begin
      $error("gate reset: FAIL");
    end
    $finish;
  end

endmodule
