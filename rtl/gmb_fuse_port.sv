module gmb_fuse_port
  import gmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctrl_port_read,
    input logic ctrl_port_program,
    input logic [FUSE_ADDR_W-1:0] ctrl_port_addr,
    input logic [FUSE_DATA_W-1:0] ctrl_port_word,
    output logic port_ctrl_read_done,
    output logic [FUSE_DATA_W-1:0] port_ctrl_rdata,
    output logic port_ctrl_program_idle,

    output logic fuse_rd_req,
    output logic [FUSE_ADDR_W-1:0] fuse_rd_addr,
    input logic fuse_rd_ack,
    input logic [FUSE_DATA_W-1:0] fuse_rd_data,
    output logic fuse_pgm_req,
    output logic [FUSE_ADDR_W-1:0] fuse_pgm_addr,
    output logic [FUSE_BIT_W-1:0] fuse_pgm_bit,
    input logic fuse_pgm_ack
);

  function automatic logic [FUSE_BIT_W-1:0] lowest_one(logic [FUSE_DATA_W-1:0] word);
    lowest_one = '0;
    for (int bit_index = int'(FUSE_DATA_W) - 1; bit_index >= 0; bit_index--) begin
      if (word[bit_index]) begin
        lowest_one = FUSE_BIT_W'(bit_index);
      end
    end
  endfunction

  logic rd_req_q;
  logic [FUSE_ADDR_W-1:0] rd_addr_q;
  logic [FUSE_DATA_W-1:0] rd_data_q;
  logic rd_take;
  logic pgm_req_q;
  logic [FUSE_ADDR_W-1:0] pgm_addr_q;
  logic [FUSE_BIT_W-1:0] pgm_bit_q;
  logic [FUSE_DATA_W-1:0] pgm_word_q;
  logic pgm_take;
  logic pgm_issue;

  // reads
  assign rd_take = rd_req_q && fuse_rd_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q  <= 1'b0;
      rd_addr_q <= '0;
    end else if (ctrl_port_read) begin
      rd_req_q  <= 1'b1;
      rd_addr_q <= ctrl_port_addr;
    end else if (rd_take) begin
      rd_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= '0;
    end else if (rd_take) begin
      rd_data_q <= fuse_rd_data;
    end
  end

  // One bit per request, lowest bit first. The request stays low for a cycle between two
  // bits.
  assign pgm_take  = pgm_req_q && fuse_pgm_ack;
  assign pgm_issue = !pgm_req_q && (pgm_word_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pgm_word_q <= '0;
      pgm_addr_q <= '0;
    end else if (ctrl_port_program) begin
      pgm_word_q <= ctrl_port_word;
      pgm_addr_q <= ctrl_port_addr;
    end else if (pgm_take) begin
      pgm_word_q[pgm_bit_q] <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pgm_req_q <= 1'b0;
      pgm_bit_q <= '0;
    end else if (pgm_issue) begin
      pgm_req_q <= 1'b1;
      pgm_bit_q <= lowest_one(pgm_word_q);
    end else if (pgm_take) begin
      pgm_req_q <= 1'b0;
    end
  end

  assign port_ctrl_read_done = rd_take;
  assign port_ctrl_rdata = rd_data_q;
  assign port_ctrl_program_idle = !pgm_req_q && (pgm_word_q == '0);

  assign fuse_rd_req = rd_req_q;
  assign fuse_rd_addr = rd_addr_q;
  assign fuse_pgm_req = pgm_req_q;
  assign fuse_pgm_addr = pgm_addr_q;
  assign fuse_pgm_bit = pgm_bit_q;

endmodule
