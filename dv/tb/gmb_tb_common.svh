// Body shared by the production, safety and layout benches. The bench declares clk,
// tck, rst_n, tdo, tdo_en, the ports of gmb_tb_ports.svh and the parameters
// FUSE_DELAY_MAX and FUSE_SEED, and connects the fuse nets below to its top.

// fuse port
logic fuse_rd_req;
logic [FUSE_ADDR_W-1:0] fuse_rd_addr;
logic fuse_rd_ack;
logic [FUSE_DATA_W-1:0] fuse_rd_data;
logic fuse_pgm_req;
logic [FUSE_ADDR_W-1:0] fuse_pgm_addr;
logic [FUSE_BIT_W-1:0] fuse_pgm_bit;
logic fuse_pgm_ack;

`include "gmb_tb_fault.svh"

// tdo and tdo_en of the last rising edge of tck, read by the TAP master at the falling edge
logic [1:0] tb_tdo_sample;

always @(posedge tck) tb_tdo_sample <= {tdo_en, tdo};

gmb_efuse_model #(
    .WORDS(FUSE_WORDS),
    .ACK_DELAY_MAX(FUSE_DELAY_MAX),
    .SEED(FUSE_SEED)
) u_efuse (
    .clk(clk),
    .rst_n(rst_n),
    .check_en(tb_check_en),
    .rd_req(fuse_rd_req),
    .rd_addr(fuse_rd_addr),
    .rd_ack(fuse_rd_ack),
    .rd_data(fuse_rd_data),
    .pgm_req(fuse_pgm_req),
    .pgm_addr(fuse_pgm_addr),
    .pgm_bit(fuse_pgm_bit),
    .pgm_ack(fuse_pgm_ack),
    .fault_we(tb_fuse_fault_we),
    .fault_addr(tb_fuse_fault_addr),
    .fault_no_pgm(tb_fuse_fault_no_pgm),
    .fault_read_one(tb_fuse_fault_read_one),
    .bd_we(tb_fuse_bd_we),
    .bd_clear(tb_fuse_bd_clear),
    .bd_addr(tb_fuse_bd_addr),
    .bd_wdata(tb_fuse_bd_wdata),
    .bd_rdata(tb_fuse_bd_rdata),
    .rd_count(tb_fuse_rd_count),
    .pgm_count(tb_fuse_pgm_count)
);
