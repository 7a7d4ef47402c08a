module tb_ecc_case
  import gmb_pkg::*;
#(
    parameter int unsigned DATA_BITS = ECC_DATA_MIN,
    parameter int unsigned KINDS = 6
) (
    input string folder,
    input logic start,
    output logic done,
    output int unsigned checked[KINDS],
    output int unsigned failed[KINDS]
);

  localparam int unsigned REPORT_LIMIT = 10;

  logic [DATA_W-1:0] data;
  logic [DATA_W-1:0] enc_raw;
  logic [DATA_W-1:0] raw;
  logic [DATA_W-1:0] dec_data;
  logic [SYND_W-1:0] dec_syndrome;
  gmb_ecc_class_e dec_class;

  gmb_ecc_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_enc (
      .data(data),
      .enc_raw(enc_raw)
  );

  gmb_ecc_dec #(
      .DATA_BITS(DATA_BITS)
  ) u_dec (
      .raw(raw),
      .dec_data(dec_data),
      .dec_syndrome(dec_syndrome),
      .dec_class(dec_class)
  );

  gmb_ecc_dec_chk #(
      .DATA_BITS(DATA_BITS)
  ) u_dec_chk (
      .raw(raw),
      .dec_data(dec_data),
      .dec_syndrome(dec_syndrome),
      .dec_class(dec_class)
  );

  initial begin
    int file;
    int unsigned kind;
    logic [DATA_W-1:0] vector_data;
    logic [DATA_W-1:0] expect_raw;
    logic [DATA_W-1:0] vector_raw;
    logic [DATA_W-1:0] expect_data;
    logic [SYND_W-1:0] expect_syndrome;
    logic [1:0] expect_class;
    int unsigned reported;
    string path;

    done = 1'b0;
    reported = 0;
    for (int unsigned index = 0; index < KINDS; index++) begin
      checked[index] = 0;
      failed[index]  = 0;
    end
    data = '0;
    raw  = '0;
    wait (start);

    path = $sformatf("%s/d%0d.txt", folder, DATA_BITS);
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("d%0d: cannot open %s", DATA_BITS, path);
      failed[0]++;
    end else begin
      while ($fscanf(
          file,
          "%d %h %h %h %h %h %h\n",
          kind,
          vector_data,
          expect_raw,
          vector_raw,
          expect_data,
          expect_syndrome,
          expect_class
      ) == 7) begin
        data = vector_data;
        raw  = vector_raw;
        #1;
        if (kind >= KINDS) begin
          $error("d%0d: vector kind %0d unknown", DATA_BITS, kind);
          failed[0]++;
          continue;
        end
        checked[kind]++;
        if (enc_raw !== expect_raw || dec_data !== expect_data ||
            dec_syndrome !== expect_syndrome || dec_class !== gmb_ecc_class_e'(expect_class)) begin
          failed[kind]++;
          if (reported < REPORT_LIMIT) begin
            reported++;
            $display(
                "d%0d mismatch: data %h raw %h: encoded %h expected %h, decoded %h expected %h, syndrome %h expected %h, class %0d expected %0d",
                DATA_BITS, vector_data, vector_raw, enc_raw, expect_raw, dec_data, expect_data,
                dec_syndrome, expect_syndrome, dec_class, expect_class);
          end
        end
      end
      if (!$feof(file)) begin
        $error("d%0d: unparsed line in %s", DATA_BITS, path);
        failed[0]++;
      end
      $fclose(file);
    end
    done = 1'b1;
  end

endmodule
