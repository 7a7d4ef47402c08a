module gmb_efuse_model
  import gmb_pkg::*;
#(
    parameter int unsigned WORDS = FUSE_WORDS,
    parameter int unsigned ACK_DELAY_MAX = 4,
    parameter logic [31:0] SEED = 32'd1
) (
    input logic clk,
    input logic rst_n,
    input logic check_en,

    input logic rd_req,
    input logic [FUSE_ADDR_W-1:0] rd_addr,
    output logic rd_ack,
    output logic [FUSE_DATA_W-1:0] rd_data,
    input logic pgm_req,
    input logic [FUSE_ADDR_W-1:0] pgm_addr,
    input logic [FUSE_BIT_W-1:0] pgm_bit,
    output logic pgm_ack,

    input logic fault_we,
    input logic [FUSE_ADDR_W-1:0] fault_addr,
    input logic [FUSE_DATA_W-1:0] fault_no_pgm,
    input logic [FUSE_DATA_W-1:0] fault_read_one,

    input logic bd_we,
    input logic bd_clear,
    input logic [FUSE_ADDR_W-1:0] bd_addr,
    input logic [FUSE_DATA_W-1:0] bd_wdata,
    output logic [FUSE_DATA_W-1:0] bd_rdata,

    output logic [31:0] rd_count,
    output logic [31:0] pgm_count
);

  localparam int unsigned DELAY_W = 16;

  typedef enum logic [1:0] {
    PORT_IDLE,
    PORT_WAIT,
    PORT_DONE
  } port_state_e;

  // fuse array and per-bit faults; the array has no reset, like the fuses
  logic [FUSE_DATA_W-1:0] fuse_q[WORDS];
  logic [FUSE_DATA_W-1:0] no_pgm_q[WORDS];
  logic [FUSE_DATA_W-1:0] read_one_q[WORDS];

  initial begin
    for (int w = 0; w < int'(WORDS); w++) begin
      fuse_q[w] = '0;
      no_pgm_q[w] = '0;
      read_one_q[w] = '0;
    end
  end

  // acknowledge delay, 1 to ACK_DELAY_MAX cycles from a xorshift sequence
  logic [31:0] random_q;
  logic [DELAY_W-1:0] delay_next;

  function automatic logic [31:0] xorshift(logic [31:0] value);
    logic [31:0] result;
    result = value;
    result = result ^ (result << 13);
    result = result ^ (result >> 17);
    result = result ^ (result << 5);
    return result;
  endfunction

  assign delay_next = DELAY_W'(1 + (random_q % ((ACK_DELAY_MAX > 0) ? ACK_DELAY_MAX : 1)));

  // read port
  port_state_e rd_state_q;
  logic [DELAY_W-1:0] rd_wait_q;
  logic rd_start;
  logic rd_fire;

  assign rd_start = rd_state_q == PORT_IDLE && rd_req === 1'b1;
  assign rd_fire  = (rd_start && delay_next == 1) || (rd_state_q == PORT_WAIT && rd_wait_q == 1);

  // program port
  port_state_e pgm_state_q;
  logic [DELAY_W-1:0] pgm_wait_q;
  logic pgm_start;
  logic pgm_fire;

  assign pgm_start = pgm_state_q == PORT_IDLE && pgm_req === 1'b1 && !rd_start;
  assign pgm_fire = (pgm_start && delay_next == 1) || (pgm_state_q == PORT_WAIT && pgm_wait_q == 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q <= PORT_IDLE;
      rd_wait_q <= '0;
      pgm_state_q <= PORT_IDLE;
      pgm_wait_q <= '0;
      rd_ack <= 1'b0;
      pgm_ack <= 1'b0;
      rd_data <= 'x;
    end else begin
      rd_ack  <= 1'b0;
      pgm_ack <= 1'b0;
      rd_data <= 'x;

      case (rd_state_q)
        PORT_IDLE: begin
          if (rd_start) begin
            rd_state_q <= rd_fire ? PORT_DONE : PORT_WAIT;
            rd_wait_q  <= delay_next - 1'b1;
          end
        end
        PORT_WAIT: begin
          rd_wait_q <= rd_wait_q - 1'b1;
          if (rd_fire) rd_state_q <= PORT_DONE;
        end
        default: begin
          if (rd_req !== 1'b1) rd_state_q <= PORT_IDLE;
        end
      endcase
      if (rd_fire) begin
        rd_ack  <= 1'b1;
        rd_data <= fuse_q[rd_addr] | read_one_q[rd_addr];
      end

      case (pgm_state_q)
        PORT_IDLE: begin
          if (pgm_start) begin
            pgm_state_q <= pgm_fire ? PORT_DONE : PORT_WAIT;
            pgm_wait_q  <= delay_next - 1'b1;
          end
        end
        PORT_WAIT: begin
          pgm_wait_q <= pgm_wait_q - 1'b1;
          if (pgm_fire) pgm_state_q <= PORT_DONE;
        end
        default: begin
          if (pgm_req !== 1'b1) pgm_state_q <= PORT_IDLE;
        end
      endcase
      if (pgm_fire) pgm_ack <= 1'b1;
    end
  end

  // array, faults, delay sequence and counters; the back door comes first
  initial begin
    random_q  = (SEED != 0) ? SEED : 32'h2545_F491;
    rd_count  = 0;
    pgm_count = 0;
  end

  always @(posedge clk) begin
    if (bd_clear === 1'b1) begin
      for (int w = 0; w < int'(WORDS); w++) begin
        fuse_q[w] <= '0;
        no_pgm_q[w] <= '0;
        read_one_q[w] <= '0;
      end
    end else if (bd_we === 1'b1 && int'(bd_addr) < int'(WORDS)) begin
      fuse_q[bd_addr] <= bd_wdata;
    end
    if (fault_we === 1'b1 && int'(fault_addr) < int'(WORDS)) begin
      no_pgm_q[fault_addr]   <= fault_no_pgm;
      read_one_q[fault_addr] <= fault_read_one;
    end

    if (rd_start || pgm_start) random_q <= xorshift(random_q);
    if (pgm_fire) begin
      if (!no_pgm_q[pgm_addr][pgm_bit]) fuse_q[pgm_addr][pgm_bit] <= 1'b1;
      pgm_count <= pgm_count + 1;
    end
    if (rd_fire) rd_count <= rd_count + 1;
  end

  assign bd_rdata = (int'(bd_addr) < int'(WORDS)) ? fuse_q[bd_addr] : 'x;

  // port protocol
  assert property (@(posedge clk) disable iff (!rst_n || !check_en) !$isunknown({rd_req, pgm_req}))
  else $error("%m: X on a fuse request");

  assert property (@(posedge clk) disable iff (!rst_n || !check_en) !(rd_req && pgm_req))
  else $error("%m: read and program requests high together");

  assert property (@(posedge clk) disable iff (!rst_n || !check_en) rd_req |-> !$isunknown(rd_addr))
  else $error("%m: X on fuse_rd_addr");

  assert property (@(posedge clk) disable iff (!rst_n || !check_en) pgm_req |-> !$isunknown(
      {pgm_addr, pgm_bit}
  ))
  else $error("%m: X on fuse_pgm_addr or fuse_pgm_bit");

  assert property (@(posedge clk) disable iff (!rst_n || !check_en) rd_req |-> int'(rd_addr) < int'(WORDS))
  else $error("%m: fuse read of word %0d, the block has %0d", rd_addr, WORDS);

  assert property (@(posedge clk) disable iff (!rst_n || !check_en) pgm_req |-> int'(pgm_addr) < int'(WORDS))
  else $error("%m: fuse program of word %0d, the block has %0d", pgm_addr, WORDS);

  assert property (@(posedge clk) disable iff (!rst_n || !check_en)
      rd_req && !rd_ack && rd_state_q != PORT_DONE |=> rd_req && $stable(
      rd_addr
  ))
  else $error("%m: fuse read request dropped or moved before its acknowledge");

  assert property (@(posedge clk) disable iff (!rst_n || !check_en)
      pgm_req && !pgm_ack && pgm_state_q != PORT_DONE |=> pgm_req && $stable(
      {pgm_addr, pgm_bit}
  ))
  else $error("%m: fuse program request dropped or moved before its acknowledge");

  // a request that stays high after its acknowledge is the same request, not a new one
  assert property (@(posedge clk) disable iff (!rst_n || !check_en)
      rd_state_q == PORT_DONE && rd_req |-> $stable(
      rd_addr
  ))
  else $error("%m: fuse read address changed without the request falling");

  assert property (@(posedge clk) disable iff (!rst_n || !check_en)
      pgm_state_q == PORT_DONE && pgm_req |-> $stable(
      {pgm_addr, pgm_bit}
  ))
  else $error("%m: fuse program address changed without the request falling");

endmodule
