module tb_repair_shell
  import gmb_pkg::*;
;

  localparam int unsigned CASES = 7;

  // spare rows and columns at read latency 2 on the 128 x 64 macro: 112 words at column
  // mux 8 leave two spare rows, with a scrambled low row bit
  localparam gmb_macro_cfg_t RL2_BOTH = '{
      ctrl: '0,
      depth: DEPTH_W'(112),
      width: WIDTH_W'(62),
      data_width: '0,
      col_mux_log2: 2'd3,
      spare_rows: 2'd2,
      spare_cols: 2'd2,
      read_latency: 2'd2,
      ports: 2'd1,
      weight: 8'd1,
      weight_concurrent: 8'd1,
      powerup: 1'b0,
      rank: '0,
      scramble: '{
          row_bits: 4'd1,
          row_sel: '{3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0},
          row_inv: 8'h01,
          col_sel: '{2'd2, 2'd0, 2'd1},
          col_inv: 3'h1
      }
  };

  // the two-port entry's geometry at read latency 1, column mux 4 and columns scrambled
  localparam gmb_macro_cfg_t TWO_PORT_RL1 = '{
      ctrl: '0,
      depth: DEPTH_W'(124),
      width: WIDTH_W'(62),
      data_width: '0,
      col_mux_log2: 2'd2,
      spare_rows: 2'd1,
      spare_cols: 2'd2,
      read_latency: 2'd1,
      ports: 2'd2,
      weight: 8'd1,
      weight_concurrent: 8'd2,
      powerup: 1'b0,
      rank: '0,
      scramble: '{
          row_bits: 4'd0,
          row_sel: '{3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0},
          row_inv: 8'h00,
          col_sel: '{2'd2, 2'd0, 2'd1},
          col_inv: 3'h2
      }
  };

  logic clk = 1'b0;
  logic start = 1'b0;
  int unsigned seed;
  logic [CASES-1:0] done;
  int unsigned passed[CASES];
  int unsigned failed[CASES];

  always #1000 clk = ~clk;

  tb_shell_case #(
      .CFG(gmb_table_layout_pkg::MACRO_CFG[0]),
      .RAM_WORDS(256),
      .RAM_BITS(32),
      .CASE_INDEX(0)
  ) u_case0 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .done(done[0]),
      .phases_passed(passed[0]),
      .phases_failed(failed[0])
  );

  tb_shell_case #(
      .CFG(gmb_table_layout_pkg::MACRO_CFG[1]),
      .RAM_WORDS(256),
      .RAM_BITS(34),
      .CASE_INDEX(1)
  ) u_case1 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .done(done[1]),
      .phases_passed(passed[1]),
      .phases_failed(failed[1])
  );

  tb_shell_case #(
      .CFG(gmb_table_layout_pkg::MACRO_CFG[2]),
      .RAM_WORDS(2048),
      .RAM_BITS(39),
      .CASE_INDEX(2)
  ) u_case2 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .done(done[2]),
      .phases_passed(passed[2]),
      .phases_failed(failed[2])
  );

  tb_shell_case #(
      .CFG(gmb_table_layout_pkg::MACRO_CFG[3]),
      .RAM_WORDS(128),
      .RAM_BITS(64),
      .CASE_INDEX(3)
  ) u_case3 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .done(done[3]),
      .phases_passed(passed[3]),
      .phases_failed(failed[3])
  );

  tb_shell_case #(
      .CFG(RL2_BOTH),
      .RAM_WORDS(128),
      .RAM_BITS(64),
      .CASE_INDEX(4)
  ) u_case4 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .done(done[4]),
      .phases_passed(passed[4]),
      .phases_failed(failed[4])
  );

  tb_shell_case_2p #(
      .CFG(gmb_table_layout_pkg::MACRO_CFG[4]),
      .RAM_WORDS(128),
      .RAM_BITS(64),
      .CASE_INDEX(5)
  ) u_case5 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .done(done[5]),
      .phases_passed(passed[5]),
      .phases_failed(failed[5])
  );

  tb_shell_case_2p #(
      .CFG(TWO_PORT_RL1),
      .RAM_WORDS(128),
      .RAM_BITS(64),
      .CASE_INDEX(6)
  ) u_case6 (
      .clk(clk),
      .start(start),
      .seed(seed),
      .done(done[6]),
      .phases_passed(passed[6]),
      .phases_failed(failed[6])
  );

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    #5000 start = 1'b1;
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int k = 0; k < CASES; k++) begin
      total_passed += passed[k];
      total_failed += failed[k];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

endmodule
