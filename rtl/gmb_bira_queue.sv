module gmb_bira_queue #(
    parameter int unsigned DEPTH   = 2,
    parameter int unsigned ENTRY_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic queue_flush,
    input logic queue_push,
    input logic [ENTRY_W-1:0] queue_push_entry,
    input logic queue_pop,

    output logic queue_head_valid,
    output logic [ENTRY_W-1:0] queue_head,
    output logic [ENTRY_W-1:0] queue_head_next,
    output logic [$clog2(DEPTH+1)-1:0] queue_count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [DEPTH-1:0] slot_vec_t;

  logic [DEPTH-1:0][ENTRY_W-1:0] slot_q;
  slot_vec_t read_q;
  slot_vec_t write_q;
  slot_vec_t read_next;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_pop;
  logic [COUNT_W-1:0] count_keep;
  logic head_valid_q;
  logic head_valid_pop;
  logic head_valid_keep;
  logic [ENTRY_W-1:0] head_q;
  logic [ENTRY_W-1:0] second;
  logic [ENTRY_W-1:0] head_pop;
  logic pop;

  function automatic slot_vec_t next_slot(slot_vec_t slot);
    slot_vec_t next;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      next[(index+1)%DEPTH] = slot[index];
    end
    return next;
  endfunction

  // The slots form a ring: a push writes the slot under the write pointer and a pop moves
  // the read pointer. The head is also kept in its own register, so the loop reads it
  // from flops, and a pop only chooses that register's next value and moves a pointer.
  assign pop = queue_pop && head_valid_q;
  assign read_next = next_slot(read_q);

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (queue_push && write_q[slot]) begin
        slot_q[slot] <= queue_push_entry;
      end
    end
  end

  // the entry behind the head, an and-or select of one-hot positions
  always_comb begin
    second = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      second = second | ({ENTRY_W{read_next[slot]}} & slot_q[slot]);
    end
  end

  // next state with and without a pop, so that the pop selects last
  assign head_pop = (count_q > COUNT_W'(1)) ? second : queue_push_entry;
  assign count_pop = queue_push ? count_q : count_q - 1'b1;
  assign count_keep = queue_push ? count_q + 1'b1 : count_q;
  assign head_valid_pop = queue_push || (count_q > COUNT_W'(1));
  assign head_valid_keep = queue_push || head_valid_q;

  always_ff @(posedge clk) begin
    if (pop || !head_valid_q) begin
      head_q <= pop ? head_pop : queue_push_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= slot_vec_t'(1);
      write_q <= slot_vec_t'(1);
      count_q <= '0;
      head_valid_q <= 1'b0;
    end else if (queue_flush) begin
      read_q <= slot_vec_t'(1);
      write_q <= slot_vec_t'(1);
      count_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (pop) begin
        read_q <= read_next;
      end
      if (queue_push) begin
        write_q <= next_slot(write_q);
      end
      count_q <= pop ? count_pop : count_keep;
      head_valid_q <= pop ? head_valid_pop : head_valid_keep;
    end
  end

  assign queue_head_valid = head_valid_q;
  assign queue_head = head_q;
  assign queue_head_next = head_pop;
  assign queue_count = count_q;

endmodule
