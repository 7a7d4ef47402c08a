module gmb_log_fifo
  import gmb_pkg::*;
#(
    parameter int unsigned LOG_DEPTH = 64,
    localparam int unsigned PTR_W = clog2_min1(LOG_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic merge_fifo_claim,
    output logic fifo_merge_full,
    input logic merge_fifo_write,
    input gmb_log_t merge_fifo_entry,
    input logic access_fifo_pop,
    output gmb_log_head_t fifo_access_head
);

  localparam int unsigned COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(LOG_DEPTH - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(LOG_DEPTH);

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] read_ptr_next;
  logic [COUNT_W-1:0] level_q;
  logic [COUNT_W-1:0] reserved_q;
  logic [COUNT_W-1:0] reserved_next;
  logic full_q;
  logic fetch_q;
  logic head_valid_q;
  gmb_log_t head_q;
  gmb_log_t ram_read_entry;
  logic level_one;
  logic level_many;
  logic fetch_start;
  logic head_bypass;

  // claims count entries already chosen by the merge but not yet in the ram
  always_comb begin
    reserved_next = reserved_q;
    if (merge_fifo_claim && !access_fifo_pop) begin
      reserved_next = reserved_q + COUNT_W'(1);
    end else if (!merge_fifo_claim && access_fifo_pop) begin
      reserved_next = reserved_q - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      full_q <= 1'b0;
    end else begin
      reserved_q <= reserved_next;
      full_q <= (reserved_next == COUNT_FULL);
    end
  end

  assign fifo_merge_full = full_q;

  // pointers and level
  assign read_ptr_next   = (read_ptr_q == PTR_LAST) ? '0 : read_ptr_q + PTR_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (merge_fifo_write) begin
      write_ptr_q <= (write_ptr_q == PTR_LAST) ? '0 : write_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (access_fifo_pop) begin
      read_ptr_q <= read_ptr_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (merge_fifo_write && !access_fifo_pop) begin
      level_q <= level_q + COUNT_W'(1);
    end else if (!merge_fifo_write && access_fifo_pop) begin
      level_q <= level_q - COUNT_W'(1);
    end
  end

  // entry storage
  gmb_ram_2p #(
      .WIDTH($bits(gmb_log_t)),
      .DEPTH(LOG_DEPTH)
  ) u_ram (
      .clk(clk),
      .write_en(merge_fifo_write),
      .write_addr(write_ptr_q),
      .write_data(merge_fifo_entry),
      .read_en(fetch_start),
      .read_addr(read_ptr_next),
      .read_data(ram_read_entry)
  );

  // head prefetch
  // A write into an empty log, or one that lands just behind a popped last entry, goes
  // straight into the head register because the ram cannot return it in the same cycle.
  assign level_one   = (level_q == COUNT_W'(1));
  assign level_many  = (level_q > COUNT_W'(1));
  assign fetch_start = access_fifo_pop && level_many;
  assign head_bypass = merge_fifo_write && ((level_q == '0) || (access_fifo_pop && level_one));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= fetch_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (fetch_q || head_bypass) begin
      head_valid_q <= 1'b1;
    end else if (access_fifo_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (fetch_q) begin
      head_q <= ram_read_entry;
    end else if (head_bypass) begin
      head_q <= merge_fifo_entry;
    end
  end

  assign fifo_access_head.valid = head_valid_q;
  assign fifo_access_head.level = LOG_LEVEL_W'(level_q);
  assign fifo_access_head.entry = head_q;

endmodule
