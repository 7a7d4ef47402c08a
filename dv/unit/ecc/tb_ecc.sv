module tb_ecc;

  // data widths of the vector files, as ecc_vectors.py writes them
  localparam int unsigned CASES = 14;
  localparam int unsigned WIDTH[CASES] = '{
      8,
      11,
      12,
      16,
      26,
      27,
      32,
      57,
      58,
      64,
      120,
      121,
      128,
      135
  };
  localparam int unsigned KINDS = 6;
  localparam string KIND_NAME[KINDS] = '{"example", "clean", "single", "double", "upper", "triple"};

  string folder;
  logic start = 1'b0;
  logic [CASES-1:0] done;
  int unsigned checked[CASES][KINDS];
  int unsigned failed[CASES][KINDS];

  for (genvar index = 0; index < CASES; index++) begin : g_case
    tb_ecc_case #(
        .DATA_BITS(WIDTH[index]),
        .KINDS(KINDS)
    ) u_case (
        .folder(folder),
        .start(start),
        .done(done[index]),
        .checked(checked[index]),
        .failed(failed[index])
    );
  end

  initial begin
    int unsigned passed;
    int unsigned failures;
    if (!$value$plusargs("vectors=%s", folder)) begin
      $fatal(1, "tb_ecc needs +vectors=<folder>");
    end
    start = 1'b1;
    wait (&done);

    // one test per width and kind of vector; a width that has a kind counts it once
    passed   = 0;
    failures = 0;
    for (int unsigned index = 0; index < CASES; index++) begin
      for (int unsigned kind = 0; kind < KINDS; kind++) begin
        if (checked[index][kind] == 0 && failed[index][kind] == 0) begin
          continue;
        end
        if (failed[index][kind] == 0) begin
          passed++;
          $display("pass d%0d %s: %0d vectors", WIDTH[index], KIND_NAME[kind],
                   checked[index][kind]);
        end else begin
          failures++;
          $display("FAIL d%0d %s: %0d of %0d vectors", WIDTH[index], KIND_NAME[kind],
                   failed[index][kind], checked[index][kind]);
        end
      end
    end
    // every width must have had its clean, single, double and upper vectors
    for (int unsigned index = 0; index < CASES; index++) begin
      for (int unsigned kind = 1; kind < KINDS; kind++) begin
        if (checked[index][kind] == 0) begin
          failures++;
          $display("FAIL d%0d %s: no vectors", WIDTH[index], KIND_NAME[kind]);
        end
      end
    end
    if (checked[0][0] != 3) begin
      failures++;
      $display("FAIL d8 example: %0d vectors, not 3", checked[0][0]);
    end
    $display("%0d passed, %0d failed", passed, failures);
    $finish;
  end

endmodule
