// behavioural stand-in for the lane unit test only: the test path of an ecc collar with its
// own code from tb_lane_pkg, no online window, and the functional pins passed through raw
module gmb_collar
  import gmb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter bit SAFETY = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic func_rst_n,
    input logic win_rst_n,

    input logic wrap_collar_hold,
    input logic win_req,
    input logic win_gnt,
    input gmb_win_down_t win_collar,
    output gmb_win_up_t collar_win,
    output logic collar_wrap_win_stall,

    input logic wrap_collar_run_en,
    input logic wrap_collar_run_clear,
    input logic wrap_collar_abort,
    input logic wrap_collar_finish,
    output logic collar_wrap_test_mode,
    input gmb_ecc_mode_e wrap_collar_ecc_mode,

    input logic lane_collar_ce,
    input logic lane_collar_we,
    input logic [ADDR_W-1:0] lane_collar_addr,
    input logic [DATA_W-1:0] lane_collar_wdata,
    input logic [DATA_W-1:0] lane_collar_inject,
    input logic lane_collar_re,
    input logic [ADDR_W-1:0] lane_collar_raddr,
    input logic lane_collar_pop,
    output logic [DATA_W-1:0] collar_lane_rdata,
    output logic [SYND_W-1:0] collar_lane_syndrome,
    output gmb_ecc_class_e collar_lane_class,

    input logic func_ce,
    input logic func_we,
    input logic [ADDR_W-1:0] func_addr,
    input logic [DATA_W-1:0] func_wdata,
    input logic [DATA_W-1:0] func_mask,
    input logic func_re,
    input logic [ADDR_W-1:0] func_raddr,
    output logic [DATA_W-1:0] func_rdata,
    output logic func_ecc_corrected,
    output logic func_ecc_uncorrectable,
    output gmb_ecc_event_t collar_wrap_ecc_event,
    output logic func_stall,

    output logic mem_ce,
    output logic mem_we,
    output logic [ADDR_W-1:0] mem_addr,
    output logic [DATA_W-1:0] mem_wdata,
    output logic [DATA_W-1:0] mem_mask,
    output logic mem_re,
    output logic [ADDR_W-1:0] mem_raddr,
    input logic [DATA_W-1:0] mem_rdata
);

  import tb_lane_pkg::*;

  localparam int unsigned TEST_LAT = cfg_test_latency(CFG);
  localparam int unsigned WIDTH = int'(CFG.width);
  localparam logic [DATA_W-1:0] WIDTH_MASK = DATA_W'({WIDTH{1'b1}});
  localparam logic [ADDR_W-1:0] ADDR_MASK = ADDR_W'({clog2_min1(int'(CFG.depth)) {1'b1}});
  localparam bit TWO_PORT = cfg_two_port(CFG);
  localparam bit ECC = cfg_ecc(CFG);
  localparam int unsigned RETURN_DEPTH = TEST_LAT + 1;
  localparam tb_columns_t COLUMNS = tb_columns(CFG);
  // stage of read_pend_q in which the macro returns the word
  localparam int unsigned MACRO_STAGE = ECC ? TEST_LAT - 2 : 0;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [SYND_W-1:0] syndrome;
    gmb_ecc_class_e ecc_class;
  } word_t;

  logic test_mode_q;
  logic flush;
  logic coded;
  logic test_valid_q;
  logic test_we_q;
  logic [ADDR_W-1:0] test_addr_q;
  logic [DATA_W-1:0] test_wdata_q;
  logic test_read_valid_q;
  logic [ADDR_W-1:0] test_raddr_q;
  logic test_ce;
  logic test_re;
  logic [TEST_LAT-1:0] read_pend_q;
  word_t decode_q;
  word_t return_q[$];
  word_t return_word;
  int unsigned return_count_q;

  assign flush = wrap_collar_run_clear | wrap_collar_abort;
  assign coded = ECC && (wrap_collar_ecc_mode != ECC_RAW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_mode_q <= 1'b0;
    end else if (wrap_collar_abort || wrap_collar_finish) begin
      test_mode_q <= 1'b0;
    end else if (wrap_collar_run_clear) begin
      test_mode_q <= 1'b1;
    end
  end

  assign collar_wrap_test_mode = test_mode_q;
  assign func_stall = test_mode_q | wrap_collar_hold;
  assign collar_win = '0;
  assign collar_wrap_win_stall = 1'b0;

  // test port, held for the next run cycle; a coded write is encoded, then injected
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_valid_q <= 1'b0;
      test_read_valid_q <= 1'b0;
    end else if (flush) begin
      test_valid_q <= 1'b0;
      test_read_valid_q <= 1'b0;
    end else if (wrap_collar_run_en) begin
      test_valid_q <= lane_collar_ce && (lane_collar_we || !TWO_PORT);
      test_read_valid_q <= TWO_PORT && (lane_collar_ce && !lane_collar_we || lane_collar_re);
    end
  end

  always_ff @(posedge clk) begin
    if (lane_collar_ce) begin
      test_we_q   <= lane_collar_we;
      test_addr_q <= lane_collar_addr & ADDR_MASK;
    end
    if (lane_collar_ce && lane_collar_we) begin
      if (coded) begin
        test_wdata_q <= tb_encode(CFG, COLUMNS, lane_collar_wdata) ^ lane_collar_inject;
      end else begin
        test_wdata_q <= lane_collar_wdata & WIDTH_MASK;
      end
      if (!coded && lane_collar_inject != '0) begin
        $error("inject mask %h outside the injection modes", lane_collar_inject);
      end
    end
    if (TWO_PORT && (lane_collar_ce && !lane_collar_we || lane_collar_re)) begin
      test_raddr_q <= (lane_collar_re ? lane_collar_raddr : lane_collar_addr) & ADDR_MASK;
    end
  end

  assign test_ce = test_valid_q & wrap_collar_run_en;
  assign test_re = TWO_PORT ? test_read_valid_q & wrap_collar_run_en : test_ce & ~test_we_q;

  always_comb begin
    if (func_stall) begin
      mem_ce = test_ce;
      mem_we = test_we_q;
      mem_addr = test_addr_q;
      mem_wdata = test_wdata_q;
      mem_mask = WIDTH_MASK;
      mem_re = TWO_PORT && test_re;
      mem_raddr = TWO_PORT ? test_raddr_q : '0;
    end else begin
      mem_ce = func_ce;
      mem_we = func_we;
      mem_addr = func_addr & ADDR_MASK;
      mem_wdata = func_wdata & WIDTH_MASK;
      mem_mask = func_mask & WIDTH_MASK;
      mem_re = TWO_PORT && func_re;
      mem_raddr = TWO_PORT ? func_raddr & ADDR_MASK : '0;
    end
  end

  assign func_rdata = mem_rdata & WIDTH_MASK;
  assign func_ecc_corrected = 1'b0;
  assign func_ecc_uncorrectable = 1'b0;
  assign collar_wrap_ecc_event = '0;

  // read return: the macro's latency, the decode register of an ecc entry, then the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pend_q <= '0;
    end else if (flush) begin
      read_pend_q <= '0;
    end else begin
      read_pend_q <= TEST_LAT'({read_pend_q, test_mode_q & test_re});
    end
  end

  always_ff @(posedge clk) begin
    logic [DATA_W-1:0] data;
    logic [SYND_W-1:0] syndrome;
    gmb_ecc_class_e ecc_class;
    decode_q.data <= mem_rdata & WIDTH_MASK;
    decode_q.syndrome <= '0;
    decode_q.ecc_class <= CLASS_NONE;
    if (coded && read_pend_q[MACRO_STAGE]) begin
      tb_decode(CFG, COLUMNS, mem_rdata & WIDTH_MASK, data, syndrome, ecc_class);
      decode_q.data <= data;
      decode_q.syndrome <= syndrome;
      decode_q.ecc_class <= ecc_class;
    end
  end

  always_comb begin
    if (ECC) begin
      return_word = decode_q;
    end else begin
      return_word.data = mem_rdata & WIDTH_MASK;
      return_word.syndrome = '0;
      return_word.ecc_class = CLASS_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    logic valid;
    logic pop;
    if (!rst_n) begin
      return_q.delete();
    end else if (flush) begin
      return_q.delete();
    end else begin
      valid = read_pend_q[TEST_LAT-1];
      pop   = lane_collar_pop;
      if (valid) return_q.push_back(return_word);
      if (pop) begin
        if (return_q.size() == 0) begin
          $error("lane pops an empty return buffer");
        end else begin
          void'(return_q.pop_front());
        end
      end
      if (return_q.size() > RETURN_DEPTH) begin
        $error("return buffer holds %0d words, above %0d", return_q.size(), RETURN_DEPTH);
      end
    end
  end

  // the word of the pop, straight from the decode register when the buffer is empty
  always_comb begin
    word_t head;
    head = (return_q.size() != 0) ? return_q[0] : return_word;
    collar_lane_rdata = head.data;
    collar_lane_syndrome = head.syndrome;
    collar_lane_class = head.ecc_class;
  end

  assign return_count_q = return_q.size();

endmodule
