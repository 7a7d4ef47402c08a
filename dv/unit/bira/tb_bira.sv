module tb_bira
  import gmb_pkg::*;
#(
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned SPARE_COLS = 2,
    parameter int unsigned WIDTH = 144,
    parameter int unsigned DEPTH = 1536,
    parameter int unsigned COL_MUX_LOG2 = 3
) (
    input logic clk,
    input logic rst_n,

    input logic run_en,
    input logic run_clear,
    input logic run_abort,
    input logic finish,

    input logic fail_valid,
    input logic [ROW_W-1:0] fail_row,
    input logic [DATA_W-1:0] fail_bits,
    input logic [31:0] fail_junk,

    input logic [SPARE_MAX-1:0] in_use_row_en,
    input logic [SPARE_MAX-1:0][ROW_W-1:0] in_use_row_addr,
    input logic [SPARE_MAX-1:0] in_use_col_en,
    input logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] in_use_col_addr,

    output logic done,
    output logic repairable,
    output logic [SPARE_MAX-1:0] row_new,
    output logic [SPARE_MAX-1:0] col_new,
    output logic [SPARE_MAX-1:0] alloc_row_en,
    output logic [SPARE_MAX-1:0][ROW_W-1:0] alloc_row_addr,
    output logic [SPARE_MAX-1:0] alloc_col_en,
    output logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] alloc_col_addr,

    output logic [ 1:0] cfg_spare_rows,
    output logic [ 1:0] cfg_spare_cols,
    output logic [ 7:0] cfg_width,
    output logic [15:0] cfg_row_count
);

  localparam gmb_macro_cfg_t CFG = '{
      ctrl: '0,
      depth: DEPTH_W'(DEPTH),
      width: WIDTH_W'(WIDTH),
      col_mux_log2: COL_MUX_LOG2_W'(COL_MUX_LOG2),
      spare_rows: SPARE_CNT_W'(SPARE_ROWS),
      spare_cols: SPARE_CNT_W'(SPARE_COLS),
      read_latency: RL_W'(2),
      weight: WEIGHT_W'(1),
      powerup: 1'b0,
      rank: '0,
      scramble: '0
  };

  gmb_fail_t   fail;
  gmb_repair_t in_use;
  gmb_bira_t   result;

  // the fields the analyzer does not read carry noise
  always_comb begin
    fail = '0;
    fail.stamp = fail_junk;
    fail.addr = ADDR_W'(fail_junk);
    fail.col = fail_junk[COL_W-1:0];
    fail.elem = fail_junk[ELEM_IDX_W-1:0];
    fail.op = fail_junk[OP_IDX_W-1:0];
    fail.walk = fail_junk[WALK_W-1:0];
    fail.row = fail_row;
    fail.fail_bits = fail_bits;
    in_use.row_en = in_use_row_en;
    in_use.row_addr = in_use_row_addr;
    in_use.col_en = in_use_col_en;
    in_use.col_addr = in_use_col_addr;
  end

  gmb_bira #(
      .CFG(CFG)
  ) u_bira (
      .clk(clk),
      .rst_n(rst_n),
      .wrap_bira_run_en(run_en),
      .wrap_bira_run_clear(run_clear),
      .wrap_bira_abort(run_abort),
      .wrap_bira_finish(finish),
      .lane_bira_fail_valid(fail_valid),
      .lane_bira_fail(fail),
      .seg_bira_in_use(in_use),
      .bira_wrap_result(result)
  );

  assign done = result.done;
  assign repairable = result.repairable;
  assign row_new = result.row_new;
  assign col_new = result.col_new;
  assign alloc_row_en = result.alloc.row_en;
  assign alloc_row_addr = result.alloc.row_addr;
  assign alloc_col_en = result.alloc.col_en;
  assign alloc_col_addr = result.alloc.col_addr;

  assign cfg_spare_rows = 2'(SPARE_ROWS);
  assign cfg_spare_cols = 2'(SPARE_COLS);
  assign cfg_width = 8'(WIDTH);
  assign cfg_row_count = 16'(cfg_rows(CFG));

endmodule
