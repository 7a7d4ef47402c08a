module gmb_tb_cover_fault
  import gmb_pkg::*;
  import gmb_tb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0
) (
    input logic clk,
    input logic tb_fault_we,
    input logic [MACRO_IDX_W-1:0] tb_fault_macro,
    input logic [FAULT_IDX_W-1:0] tb_fault_index,
    input logic [FAULT_KIND_W-1:0] tb_fault_kind,
    input logic [ADDR_W-1:0] tb_fault_addr_a,
    input logic [ADDR_W-1:0] tb_fault_addr_v,
    input logic [NUM_MACROS-1:0] mem_ce,
    input logic [NUM_MACROS-1:0] mem_we,
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] mem_addr
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned SLOTS = 2 ** FAULT_IDX_W;

  typedef struct packed {
    logic [FAULT_KIND_W-1:0] kind;
    logic [ADDR_W-1:0] addr_a;
    logic [ADDR_W-1:0] addr_v;
  } slot_t;

  // copy of the fault tables, written through the same port as the SRAM models
  slot_t [NUM_MACROS-1:0][SLOTS-1:0] slots = '0;

  always @(posedge clk) begin
    if (tb_fault_we && tb_fault_macro < NUM_MACROS) begin
      slots[tb_fault_macro][tb_fault_index] <= '{
          kind: tb_fault_kind,
          addr_a: tb_fault_addr_a,
          addr_v: tb_fault_addr_v
      };
    end
  end

  // a lane read of a faulty cell or of a coupling victim or decoder partner
  logic [FAULT_KIND_W-1:0] kind;
  logic [1:0] latency;
  logic down;

  covergroup fault_read_cg;
    cp_kind: coverpoint kind {
      bins stuck = {FAULT_STUCK};
      bins trans_up = {FAULT_TRANS_UP};
      bins trans_down = {FAULT_TRANS_DOWN};
      bins cfin_rise = {FAULT_CFIN_RISE};
      bins cfin_fall = {FAULT_CFIN_FALL};
      bins cfid_rise = {FAULT_CFID_RISE};
      bins cfid_fall = {FAULT_CFID_FALL};
      bins ad_alias = {FAULT_AD_ALIAS};
      bins ad_multi = {FAULT_AD_MULTI};
      bins read_destr = {FAULT_READ_DESTR};
      bins retention = {FAULT_RETENTION};
    }
    cp_latency: coverpoint latency {bins rl1 = {1}; bins rl2 = {2};}
    cp_down: coverpoint down {bins up = {0}; bins down = {1};}
    x_kind_latency_dir: cross cp_kind, cp_latency, cp_down;
  endgroup

  fault_read_cg fault_read = new();

  always @(posedge clk) begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (mem_ce[macro] && !mem_we[macro] && gmb_tb_cover_pkg::lane_run[macro]) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (slots[macro][slot].kind != FAULT_NONE &&
              (slots[macro][slot].addr_a == mem_addr[macro] ||
               slots[macro][slot].addr_v == mem_addr[macro])) begin
            kind = slots[macro][slot].kind;
            latency = 2'(MACRO_CFG[macro].read_latency);
            down = gmb_tb_cover_pkg::lane_down[macro];
            fault_read.sample();
          end
        end
      end
    end
  end

endmodule
