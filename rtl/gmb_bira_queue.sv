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
    output logic [$clog2(DEPTH+1)-1:0] queue_count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0][ENTRY_W-1:0] slot_q;
  logic [DEPTH-1:0][ENTRY_W-1:0] slot_next;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_kept;
  logic pop;

  assign pop = queue_pop && (count_q != '0);
  assign count_kept = count_q - COUNT_W'(pop);

  // The head is always slot 0, so the loop reads it straight from a register. A pop moves
  // every slot down and a push lands behind the last kept entry.
  always_comb begin
    slot_next = slot_q;
    if (pop) begin
      for (int unsigned index = 0; index + 1 < DEPTH; index++) begin
        slot_next[index] = slot_q[index+1];
      end
    end
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (queue_push && (count_kept == COUNT_W'(index))) begin
        slot_next[index] = queue_push_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push || pop) begin
      slot_q <= slot_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (queue_flush) begin
      count_q <= '0;
    end else if (queue_push || pop) begin
      count_q <= count_kept + COUNT_W'(queue_push);
    end
  end

  assign queue_head_valid = count_q != '0;
  assign queue_head = slot_q[0];
  assign queue_count = count_q;

endmodule
