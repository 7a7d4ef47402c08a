module gmb_ram_2p #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input logic clk,
    input logic write_en,
    input logic [ADDR_W-1:0] write_addr,
    input logic [WIDTH-1:0] write_data,
    input logic read_en,
    input logic [ADDR_W-1:0] read_addr,
    output logic [WIDTH-1:0] read_data
);

`ifdef GMB_RAM_MACROS
  localparam bit MACROS = (WIDTH * DEPTH) > 4096;
`else
  localparam bit MACROS = 1'b0;
`endif

  if (MACROS) begin : g_macro
`ifdef GMB_RAM_MACROS
    // Synthesis builds arrays over 4,096 bits from the platform's 64 x 64 register file
    // macros, in columns of 64 bits and banks of 64 words. Unlike the array below, the
    // macros keep their read data only for the cycle after read_en.
    localparam int unsigned MACRO_WORDS = 64;
    localparam int unsigned MACRO_BITS = 64;
    localparam int unsigned MACRO_ADDR_W = 6;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned BANKS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned BANK_W = (BANKS <= 2) ? 1 : $clog2(BANKS);
    localparam int unsigned WORD_W = COLUMNS * MACRO_BITS;

    logic [WORD_W-1:0] write_word;
    logic [MACRO_ADDR_W-1:0] write_row;
    logic [MACRO_ADDR_W-1:0] read_row;
    logic [BANK_W-1:0] write_bank;
    logic [BANK_W-1:0] read_bank;
    logic [BANKS-1:0][WORD_W-1:0] bank_read_word;

    assign write_word = WORD_W'(write_data);
    assign write_row  = MACRO_ADDR_W'(write_addr);
    assign read_row   = MACRO_ADDR_W'(read_addr);
    assign write_bank = BANK_W'(write_addr >> MACRO_ADDR_W);
    assign read_bank  = BANK_W'(read_addr >> MACRO_ADDR_W);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .wclk(clk),
            .wen_in(write_en && (write_bank == BANK_W'(bank))),
            .waddr_in(write_row),
            .wdata_in(write_word[column*MACRO_BITS+:MACRO_BITS]),
            .wmask_in({MACRO_BITS{1'b1}}),
            .rclk(clk),
            .ren_in(read_en && (read_bank == BANK_W'(bank))),
            .raddr_in(read_row),
            .rdata_out(bank_read_word[bank][column*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    if (BANKS == 1) begin : g_one_bank
      assign read_data = WIDTH'(bank_read_word[0]);
    end else begin : g_banks
      logic [BANK_W-1:0] read_bank_q;
      logic [(2**BANK_W)-1:0][WORD_W-1:0] bank_word;

      assign bank_word = (2 ** BANK_W * WORD_W)'(bank_read_word);

      always_ff @(posedge clk) begin
        if (read_en) begin
          read_bank_q <= read_bank;
        end
      end

      assign read_data = WIDTH'(bank_word[read_bank_q]);
    end
`endif
  end else begin : g_array
    // the array has no reset and is read only through the registered port
    logic [WIDTH-1:0] mem_array[DEPTH];

    always_ff @(posedge clk) begin
      if (write_en) begin
        mem_array[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data <= mem_array[read_addr];
      end
    end
  end

endmodule
