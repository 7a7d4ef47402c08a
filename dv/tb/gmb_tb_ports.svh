// testbench side of the production, safety and layout benches, after their design ports
`ifndef GMB_TB_PORTS_SVH
`define GMB_TB_PORTS_SVH

`define GMB_TB_PORTS \
    input logic tb_check_en, \
    input logic tb_fault_we, \
    input logic [MACRO_IDX_W-1:0] tb_fault_macro, \
    input logic [FAULT_IDX_W-1:0] tb_fault_index, \
    input logic [FAULT_KIND_W-1:0] tb_fault_kind, \
    input logic [ADDR_W-1:0] tb_fault_addr_a, \
    input logic [BIT_IDX_W-1:0] tb_fault_bit_a, \
    input logic [ADDR_W-1:0] tb_fault_addr_v, \
    input logic [BIT_IDX_W-1:0] tb_fault_bit_v, \
    input logic tb_fault_value, \
    input logic [31:0] tb_fault_cycles, \
    input logic tb_bd_we, \
    input logic tb_bd_fill, \
    input logic tb_bd_clear, \
    input logic [MACRO_IDX_W-1:0] tb_bd_macro, \
    input logic [ADDR_W-1:0] tb_bd_addr, \
    input logic [DATA_W-1:0] tb_bd_wdata, \
    output logic [DATA_W-1:0] tb_bd_rdata, \
    input logic tb_fuse_fault_we, \
    input logic [FUSE_ADDR_W-1:0] tb_fuse_fault_addr, \
    input logic [FUSE_DATA_W-1:0] tb_fuse_fault_no_pgm, \
    input logic [FUSE_DATA_W-1:0] tb_fuse_fault_read_one, \
    input logic tb_fuse_bd_we, \
    input logic tb_fuse_bd_clear, \
    input logic [FUSE_ADDR_W-1:0] tb_fuse_bd_addr, \
    input logic [FUSE_DATA_W-1:0] tb_fuse_bd_wdata, \
    output logic [FUSE_DATA_W-1:0] tb_fuse_bd_rdata, \
    output logic [31:0] tb_fuse_rd_count, \
    output logic [31:0] tb_fuse_pgm_count

`endif
