module tb_ecc_record
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 20
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_MACROS-1:0] event_valid,
    input logic [NUM_MACROS-1:0] event_uncorrectable,
    input logic [NUM_MACROS-1:0][ADDR_W-1:0] event_addr,
    input logic [NUM_MACROS-1:0][SYND_W-1:0] event_syndrome,
    input logic [1:0] clear,
    output gmb_ecc_record_t [1:0] rec,
    output logic [1:0] fault_valid,
    output logic [1:0][MACRO_IDX_W-1:0] fault_macro,
    output logic [1:0][ADDR_W-1:0] fault_addr
);

  // controller 0 holds macros 0 to 17, 16 of them ecc entries (1 and 5 are not), and
  // controller 1 macros 18 (ecc) and 19
  function automatic gmb_macro_cfg_t [NUM_MACROS-1:0] bench_table();
    gmb_macro_cfg_t [NUM_MACROS-1:0] table_cfg = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      table_cfg[macro].ctrl = (macro >= 18) ? CTRL_IDX_W'(1) : CTRL_IDX_W'(0);
      table_cfg[macro].depth = DEPTH_W'(1024);
      table_cfg[macro].width = (macro == 1 || macro == 5 || macro == 19) ? WIDTH_W'(32) : WIDTH_W'(39);
      table_cfg[macro].data_width = (macro == 1 || macro == 5 || macro == 19) ? '0 : WIDTH_W'(32);
      table_cfg[macro].read_latency = RL_W'(1);
      table_cfg[macro].ports = PORTS_W'(1);
    end
    return table_cfg;
  endfunction

  localparam gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = bench_table();

  gmb_ecc_event_t [NUM_MACROS-1:0] wrap_record_event;

  always_comb begin
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      wrap_record_event[macro] = '{
          valid: event_valid[macro],
          uncorrectable: event_uncorrectable[macro],
          addr: event_addr[macro],
          syndrome: event_syndrome[macro]
      };
    end
  end

  for (genvar ctrl = 0; ctrl < 2; ctrl++) begin : g_ctrl
    gmb_ecc_record #(
        .CTRL_INDEX(ctrl),
        .NUM_MACROS(NUM_MACROS),
        .MACRO_CFG (MACRO_CFG)
    ) u_record (
        .clk(clk),
        .rst_n(rst_n),
        .wrap_record_event(wrap_record_event),
        .access_record_clear(clear[ctrl]),
        .record_access_rec(rec[ctrl]),
        .record_fault_valid(fault_valid[ctrl]),
        .record_fault_macro(fault_macro[ctrl]),
        .record_fault_addr(fault_addr[ctrl])
    );
  end

endmodule
