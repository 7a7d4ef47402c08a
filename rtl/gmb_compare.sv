module gmb_compare
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0
) (
    input logic clk,
    input logic rst_n,

    input logic wrap_compare_run_en,
    input logic wrap_compare_flush,
    input logic [STAMP_W-1:0] wrap_compare_run_count,
    input gmb_issue_t issue_compare_op,
    input gmb_ecc_mode_e wrap_compare_ecc_mode,

    output logic compare_collar_pop,
    input logic [DATA_W-1:0] collar_compare_rdata,
    input logic [SYND_W-1:0] collar_compare_syndrome,
    input gmb_ecc_class_e collar_compare_class,

    output logic compare_fifo_push,
    output gmb_fail_t compare_fifo_entry
);

  // the decode register of an ecc entry adds one cycle to the read latency
  localparam int unsigned TEST_LAT = cfg_test_latency(CFG);
  localparam bit ECC = cfg_ecc(CFG);
  localparam int unsigned WIDTH = (CFG.width == '0) ? 1 : int'(CFG.width);
  localparam logic [WIDTH:0] WIDTH_ONE = 1;
  localparam logic [WIDTH-1:0] CODED_MASK = WIDTH'((WIDTH_ONE << CFG.data_width) - 1'b1);
  localparam int unsigned GROUP_W = 12;
  localparam int unsigned GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;
  // the entry register is filled in run cycle i + T + 3 for test latency T, so its stamp is W + 2
  localparam int unsigned STAMP_AHEAD = 2;

  // what a read carries to its compare
  typedef struct packed {
    logic concurrent;
    logic invert;
    logic [ELEM_IDX_W-1:0] elem;
    logic [OP_IDX_W-1:0] op;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [ADDR_W-1:0] addr;
    gmb_bg_e bg;
    logic [WALK_W-1:0] walk;
  } read_tag_t;

  logic run_en;
  logic flush;
  gmb_ecc_mode_e ecc_mode;
  logic ecc_coded;
  logic data_counts;
  logic read_valid;
  read_tag_t read_tag;

  logic [TEST_LAT:0] tag_valid_q;
  read_tag_t [TEST_LAT:0] tag_q;

  logic valid_c1_q;
  read_tag_t tag_c1_q;
  logic [WIDTH-1:0] rdata_c1_q;
  logic [SYND_W-1:0] syndrome_c1_q;
  gmb_ecc_class_e class_c1_q;
  logic [DATA_W-1:0] expect_c1;
  logic [WIDTH-1:0] diff_c1;
  logic [GROUPS-1:0] group_c1;
  logic code_fail_c1;

  logic valid_c2_q;
  read_tag_t tag_c2_q;
  logic [WIDTH-1:0] diff_c2_q;
  logic [GROUPS-1:0] group_c2_q;
  logic [SYND_W-1:0] syndrome_c2_q;
  gmb_ecc_class_e class_c2_q;
  logic code_fail_c2_q;
  logic data_fail_c2;
  logic fail_c2;
  logic info_c2;

  logic push_c3_q;
  gmb_fail_t entry_c3_q;

  logic data_unused;

  assign run_en = wrap_compare_run_en;
  assign flush = wrap_compare_flush;

  // The mode is a level for the whole run. Double injection expects the data as read, so
  // only its class is compared.
  assign ecc_mode = ECC ? wrap_compare_ecc_mode : ECC_RAW;
  assign ecc_coded = ecc_mode != ECC_RAW;
  assign data_counts = ecc_mode != ECC_INJECT2;

  // Tag of a read, delayed to its data. A write has no operation read, so the concurrent
  // read it carries takes the one read slot of the run cycle.
  assign read_valid = (issue_compare_op.valid & ~issue_compare_op.write) | issue_compare_op.cread;

  always_comb begin
    read_tag.concurrent = issue_compare_op.cread;
    read_tag.invert = issue_compare_op.cread ? issue_compare_op.cread_invert
                                             : issue_compare_op.invert;
    read_tag.elem = issue_compare_op.elem;
    read_tag.op = issue_compare_op.op;
    read_tag.row = issue_compare_op.cread ? issue_compare_op.next_row : issue_compare_op.row;
    read_tag.col = issue_compare_op.cread ? issue_compare_op.next_col : issue_compare_op.col;
    read_tag.addr = issue_compare_op.cread ? issue_compare_op.next_addr : issue_compare_op.addr;
    read_tag.bg = issue_compare_op.bg;
    read_tag.walk = issue_compare_op.walk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else if (flush) begin
      tag_valid_q <= '0;
    end else if (run_en) begin
      tag_valid_q <= {tag_valid_q[TEST_LAT-1:0], read_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (run_en && read_valid) begin
      tag_q[0] <= read_tag;
    end
    for (int unsigned stage = 1; stage <= TEST_LAT; stage++) begin
      if (run_en && tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // read data pop, run cycle i + T + 1
  assign compare_collar_pop = run_en & tag_valid_q[TEST_LAT] & ~flush;

  always_ff @(posedge clk) begin
    if (run_en && tag_valid_q[TEST_LAT]) begin
      tag_c1_q <= tag_q[TEST_LAT];
      rdata_c1_q <= collar_compare_rdata[WIDTH-1:0];
      syndrome_c1_q <= ecc_coded ? collar_compare_syndrome : '0;
      class_c1_q <= ecc_coded ? collar_compare_class : CLASS_NONE;
    end
  end

  // expected word, xor and partial reduce
  gmb_data_gen #(
      .CFG(CFG)
  ) u_expect (
      .data_row(tag_c1_q.row),
      .data_col(tag_c1_q.col),
      .data_bg(tag_c1_q.bg),
      .data_walk(tag_c1_q.walk),
      .data_invert(tag_c1_q.invert),
      .data_coded(ecc_coded),
      .data_word(expect_c1)
  );

  // corrected data of a coded read have no check bits
  assign diff_c1 = (rdata_c1_q ^ expect_c1[WIDTH-1:0]) & (ecc_coded ? CODED_MASK : '1);

  always_comb begin
    case (ecc_mode)
      ECC_THROUGH: code_fail_c1 = syndrome_c1_q != '0;
      ECC_INJECT1: code_fail_c1 = class_c1_q != CLASS_CORRECTED;
      ECC_INJECT2: code_fail_c1 = class_c1_q != CLASS_UNCORRECTABLE;
      default: code_fail_c1 = 1'b0;
    endcase
  end

  always_comb begin
    group_c1 = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      group_c1[bit_index/GROUP_W] = group_c1[bit_index/GROUP_W] | diff_c1[bit_index];
    end
  end

  always_ff @(posedge clk) begin
    if (run_en && valid_c1_q) begin
      tag_c2_q <= tag_c1_q;
      diff_c2_q <= diff_c1;
      group_c2_q <= group_c1;
      syndrome_c2_q <= syndrome_c1_q;
      class_c2_q <= class_c1_q;
      code_fail_c2_q <= code_fail_c1;
    end
  end

  // Final reduce and entry. A through-mode read that the code corrected to the expected
  // data is logged as info, not as a fail.
  assign data_fail_c2 = |group_c2_q;
  assign fail_c2 = valid_c2_q & (code_fail_c2_q | (data_counts & data_fail_c2));
  assign info_c2 = (ecc_mode == ECC_THROUGH) & (class_c2_q == CLASS_CORRECTED) & ~data_fail_c2;

  always_ff @(posedge clk) begin
    if (run_en && fail_c2) begin
      entry_c3_q.info <= info_c2;
      entry_c3_q.ecc_class <= class_c2_q;
      entry_c3_q.syndrome <= syndrome_c2_q;
      entry_c3_q.concurrent <= tag_c2_q.concurrent;
      entry_c3_q.stamp <= wrap_compare_run_count + STAMP_W'(STAMP_AHEAD);
      entry_c3_q.addr <= tag_c2_q.addr;
      entry_c3_q.row <= tag_c2_q.row;
      entry_c3_q.col <= tag_c2_q.col;
      entry_c3_q.elem <= tag_c2_q.elem;
      entry_c3_q.op <= tag_c2_q.op;
      entry_c3_q.bg <= tag_c2_q.bg;
      entry_c3_q.walk <= tag_c2_q.walk;
      entry_c3_q.fail_bits <= DATA_W'(diff_c2_q);
    end
  end

  // stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1_q <= 1'b0;
      valid_c2_q <= 1'b0;
      push_c3_q  <= 1'b0;
    end else if (flush) begin
      valid_c1_q <= 1'b0;
      valid_c2_q <= 1'b0;
      push_c3_q  <= 1'b0;
    end else if (run_en) begin
      valid_c1_q <= tag_valid_q[TEST_LAT];
      valid_c2_q <= valid_c1_q;
      push_c3_q  <= fail_c2;
    end
  end

  // push in run cycle i + T + 4
  assign compare_fifo_push = run_en & push_c3_q & ~flush;
  assign compare_fifo_entry = entry_c3_q;

  assign data_unused = ^{collar_compare_rdata, expect_c1, tag_c2_q.invert};

endmodule
