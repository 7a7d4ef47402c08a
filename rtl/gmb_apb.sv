module gmb_apb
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
    output logic pready,
    output logic [REG_DATA_W-1:0] prdata,
    output logic pslverr,

    output logic apb_regs_valid,
    input logic regs_apb_ready,
    output logic apb_regs_write,
    output logic [REG_ADDR_W-1:0] apb_regs_addr,
    output logic [REG_DATA_W-1:0] apb_regs_wdata,
    output logic apb_regs_strb_bad,
    input logic regs_apb_rsp_valid,
    input logic regs_apb_rsp_error,
    input logic [REG_DATA_W-1:0] regs_apb_rsp_rdata
);

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_WAIT = 2'd1,
    APB_HELD = 2'd2
  } apb_state_e;

  apb_state_e state_q;
  apb_state_e state_d;
  logic up_q;
  logic taken_q;
  logic held_error_q;
  logic [REG_DATA_W-1:0] held_rdata_q;

  logic access_phase;
  logic request;
  logic complete;
  logic rsp_error;
  logic [REG_DATA_W-1:0] rsp_rdata;
  logic unused_pprot;

  assign unused_pprot = ^pprot;
  assign access_phase = psel && penable;

  // A transfer that has completed keeps PSEL and PENABLE high for at most the cycle in
  // which PREADY is seen, but a master that holds them longer must not cause a second
  // access, so taken_q blocks a new request until the access phase has ended.
  assign request = up_q && (state_q == APB_IDLE) && psel && !(penable && taken_q);

  // the register block holds its response for one cycle only, later ones are held here
  assign rsp_error = (state_q == APB_HELD) ? held_error_q : regs_apb_rsp_error;
  assign rsp_rdata = (state_q == APB_HELD) ? held_rdata_q : regs_apb_rsp_rdata;

  assign pready = access_phase &&
      (((state_q == APB_WAIT) && regs_apb_rsp_valid) || (state_q == APB_HELD));
  assign complete = pready;
  assign pslverr = pready && rsp_error;
  assign prdata = (pready && !rsp_error && !pwrite) ? rsp_rdata : '0;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      APB_IDLE: begin
        if (request && regs_apb_ready) begin
          state_d = APB_WAIT;
        end
      end
      APB_WAIT: begin
        if (regs_apb_rsp_valid) begin
          state_d = complete ? APB_IDLE : APB_HELD;
        end
      end
      APB_HELD: begin
        if (complete || !psel) begin
          state_d = APB_IDLE;
        end
      end
      default: state_d = APB_IDLE;
    endcase
  end

  // no request is presented before the first cycle after reset, so a transfer held
  // through reset is taken exactly once it has ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
      state_q <= APB_IDLE;
      taken_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
      state_q <= state_d;
      taken_q <= complete || (taken_q && access_phase);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_error_q <= 1'b0;
      held_rdata_q <= '0;
    end else if ((state_q == APB_WAIT) && regs_apb_rsp_valid) begin
      held_error_q <= regs_apb_rsp_error;
      held_rdata_q <= regs_apb_rsp_rdata;
    end
  end

  // the request is taken straight from the bus, which the master holds for the transfer
  assign apb_regs_valid = request;
  assign apb_regs_write = pwrite;
  assign apb_regs_addr = paddr;
  assign apb_regs_wdata = pwdata;
  assign apb_regs_strb_bad = pwrite && (pstrb != 4'b1111);

endmodule
