module gmb_fail_fifo
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned LOW_MARGIN = 7
) (
    input logic clk,
    input logic rst_n,

    input logic lane_fifo_flush,
    input logic lane_fifo_run_en,
    input logic compare_fifo_push,
    input gmb_fail_t compare_fifo_entry,

    input logic wrap_fifo_pop,
    output gmb_fail_t fifo_wrap_head,
    output logic fifo_wrap_empty,
    output logic fifo_wrap_low
);

  // stored fields are only as wide as this macro needs
  localparam int unsigned WIDTH = (CFG.width == '0) ? 1 : int'(CFG.width);
  localparam int unsigned ADDR_BITS = clog2_min1(int'(CFG.depth));
  localparam int unsigned ROW_BITS = clog2_min1(cfg_rows(CFG));
  localparam int unsigned COL_BITS = (CFG.col_mux_log2 == '0) ? 1 : int'(CFG.col_mux_log2);
  localparam int unsigned WALK_BITS = clog2_min1(WIDTH);
  localparam int unsigned PTR_W = clog2_min1(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam bit TWO_PORT = cfg_two_port(CFG);
  // info, class and syndrome, kept for an ecc entry only
  localparam bit ECC = cfg_ecc(CFG);
  localparam int unsigned CODE_FULL = 1 + $bits(gmb_ecc_class_e) + SYND_W;
  localparam int unsigned CODE_BITS = ECC ? CODE_FULL : 1;

  typedef struct packed {
    logic [CODE_BITS-1:0] code;
    logic concurrent;
    logic [STAMP_W-1:0] stamp;
    logic [ADDR_BITS-1:0] addr;
    logic [ROW_BITS-1:0] row;
    logic [COL_BITS-1:0] col;
    logic [ELEM_IDX_W-1:0] elem;
    logic [OP_IDX_W-1:0] op;
    gmb_bg_e bg;
    logic [WALK_BITS-1:0] walk;
    logic [WIDTH-1:0] fail_bits;
  } fifo_entry_t;

  fifo_entry_t [(2**PTR_W)-1:0] entry_q;
  fifo_entry_t push_entry;
  fifo_entry_t head_entry;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic push;
  logic pop;
  logic low_q;

  assign push = compare_fifo_push & lane_fifo_run_en & ~lane_fifo_flush;
  assign pop  = wrap_fifo_pop & (count_q != '0) & ~lane_fifo_flush;

  // narrow on push
  always_comb begin
    push_entry.code = '0;
    if (ECC) begin
      push_entry.code = CODE_BITS'({
        compare_fifo_entry.info, compare_fifo_entry.ecc_class, compare_fifo_entry.syndrome
      });
    end
    push_entry.concurrent = TWO_PORT && compare_fifo_entry.concurrent;
    push_entry.stamp = compare_fifo_entry.stamp;
    push_entry.addr = compare_fifo_entry.addr[ADDR_BITS-1:0];
    push_entry.row = compare_fifo_entry.row[ROW_BITS-1:0];
    push_entry.col = compare_fifo_entry.col[COL_BITS-1:0];
    push_entry.elem = compare_fifo_entry.elem;
    push_entry.op = compare_fifo_entry.op;
    push_entry.bg = compare_fifo_entry.bg;
    push_entry.walk = compare_fifo_entry.walk[WALK_BITS-1:0];
    push_entry.fail_bits = compare_fifo_entry.fail_bits[WIDTH-1:0];
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[wr_ptr_q] <= push_entry;
    end
  end

  // pointers and level
  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      low_q <= 1'b0;
    end else if (lane_fifo_flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      low_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
      low_q   <= count_next >= COUNT_W'(DEPTH - LOW_MARGIN);
    end
  end

  // widen the head
  assign head_entry = entry_q[rd_ptr_q];

  always_comb begin
    fifo_wrap_head = '0;
    if (ECC) begin
      {fifo_wrap_head.info, fifo_wrap_head.ecc_class, fifo_wrap_head.syndrome} =
          CODE_FULL'(head_entry.code);
    end
    fifo_wrap_head.concurrent = TWO_PORT && head_entry.concurrent;
    fifo_wrap_head.stamp = head_entry.stamp;
    fifo_wrap_head.addr = ADDR_W'(head_entry.addr);
    fifo_wrap_head.row = ROW_W'(head_entry.row);
    fifo_wrap_head.col = COL_W'(head_entry.col);
    fifo_wrap_head.elem = head_entry.elem;
    fifo_wrap_head.op = head_entry.op;
    fifo_wrap_head.bg = head_entry.bg;
    fifo_wrap_head.walk = WALK_W'(head_entry.walk);
    fifo_wrap_head.fail_bits = DATA_W'(head_entry.fail_bits);
  end

  assign fifo_wrap_empty = (count_q == '0);
  assign fifo_wrap_low   = low_q;

endmodule
