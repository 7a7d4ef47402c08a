module gmb_apb_miter_fv
  import gmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [REG_ADDR_W-1:0] paddr,
    input logic [REG_DATA_W-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic regs_apb_ready,
    input logic regs_apb_rsp_valid,
    input logic regs_apb_rsp_error,
    input logic [REG_DATA_W-1:0] regs_apb_rsp_rdata
);

  typedef struct packed {
    logic pready;
    logic [REG_DATA_W-1:0] prdata;
    logic pslverr;
    logic apb_regs_valid;
    logic apb_regs_write;
    logic [REG_ADDR_W-1:0] apb_regs_addr;
    logic [REG_DATA_W-1:0] apb_regs_wdata;
    logic apb_regs_strb_bad;
  } apb_outputs_t;

  apb_outputs_t gold;
  apb_outputs_t mutant;

  // the unchanged port and the copy that holds the mutant, on the same inputs
  gmb_apb u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(gold.pready),
      .prdata(gold.prdata),
      .pslverr(gold.pslverr),
      .apb_regs_valid(gold.apb_regs_valid),
      .regs_apb_ready(regs_apb_ready),
      .apb_regs_write(gold.apb_regs_write),
      .apb_regs_addr(gold.apb_regs_addr),
      .apb_regs_wdata(gold.apb_regs_wdata),
      .apb_regs_strb_bad(gold.apb_regs_strb_bad),
      .regs_apb_rsp_valid(regs_apb_rsp_valid),
      .regs_apb_rsp_error(regs_apb_rsp_error),
      .regs_apb_rsp_rdata(regs_apb_rsp_rdata)
  );

  gmb_apb_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(mutant.pready),
      .prdata(mutant.prdata),
      .pslverr(mutant.pslverr),
      .apb_regs_valid(mutant.apb_regs_valid),
      .regs_apb_ready(regs_apb_ready),
      .apb_regs_write(mutant.apb_regs_write),
      .apb_regs_addr(mutant.apb_regs_addr),
      .apb_regs_wdata(mutant.apb_regs_wdata),
      .apb_regs_strb_bad(mutant.apb_regs_strb_bad),
      .regs_apb_rsp_valid(regs_apb_rsp_valid),
      .regs_apb_rsp_error(regs_apb_rsp_error),
      .regs_apb_rsp_rdata(regs_apb_rsp_rdata)
  );

  // environment: reset in the first cycle, then free, and a free APB master
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // The register block answers exactly in the second cycle after it accepts a request and
  // never otherwise, with free error and read data. The same model is the property that
  // gmb_regs_rsp_fv proves of the register block.
  logic accept;
  logic model_rsp_valid;

  assign accept = gold.apb_regs_valid && regs_apb_ready;

  gmb_regs_rsp_model u_model (
      .clk(clk),
      .rst_n(rst_n),
      .accept(accept),
      .rsp_valid(model_rsp_valid)
  );

  always_comb begin
    assume (regs_apb_rsp_valid == model_rsp_valid);
  end

  // both copies drive the same APB response and the same register requests
  always_comb begin
    assert (mutant == gold);
  end

  // reachable states: a response held for a late PENABLE, and held registers that differ
  // between the copies while the ports agree
  localparam logic [1:0] APB_HELD = 2'd2;

  always_comb begin
    if (rst_n) begin
      cover (u_gold.state_q == APB_HELD && gold.pready && !pwrite);
      cover (u_gold.held_rdata_q != u_mutant.held_rdata_q);
    end
  end

endmodule
