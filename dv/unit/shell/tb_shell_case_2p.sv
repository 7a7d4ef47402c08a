module tb_shell_case_2p
  import gmb_pkg::*;
  import gmb_tb_pkg::*;
#(
    parameter gmb_macro_cfg_t CFG = '0,
    parameter int unsigned RAM_WORDS = 128,
    parameter int unsigned RAM_BITS = 64,
    parameter int unsigned CASE_INDEX = 0,
    parameter int unsigned PHASES = 7,
    parameter int unsigned OPS = 3000
) (
    input logic clk,
    input logic start,
    input int unsigned seed,
    output logic done,
    output int unsigned phases_passed,
    output int unsigned phases_failed
);

  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned DEPTH = int'(CFG.depth);
  localparam int unsigned COL_MUX_LOG2 = int'(CFG.col_mux_log2);
  localparam int unsigned ROWS = DEPTH >> COL_MUX_LOG2;
  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);
  localparam int unsigned READ_LAT = (CFG.read_latency == 2'd2) ? 2 : 1;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_WORDS);
  localparam int unsigned FAULTS = 6;
  // both spares of each kind on one row and one data bit
  localparam int unsigned DOUBLED_PHASE = PHASES - 1;

  // both ports of the shell and of the reference model
  logic mem_ce;
  logic mem_we;
  logic [ADDR_W-1:0] mem_addr;
  logic [DATA_W-1:0] mem_wdata;
  logic mem_re;
  logic [ADDR_W-1:0] mem_raddr;
  logic [DATA_W-1:0] shell_rdata;
  logic [DATA_W-1:0] ref_rdata;
  logic [SPARE_MAX-1:0] spare_row_en;
  logic [SPARE_MAX-1:0][ROW_W-1:0] spare_row_addr;
  logic [SPARE_MAX-1:0] spare_col_en;
  logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] spare_col_addr;

  logic fault_we;
  logic [FAULT_IDX_W-1:0] fault_index;
  gmb_fault_t fault_data;

  logic ram_wen;
  logic [RAM_ADDR_W-1:0] ram_waddr;
  logic [RAM_BITS-1:0] ram_wdata;
  logic ram_ren;
  logic [RAM_ADDR_W-1:0] ram_raddr;
  logic [RAM_BITS-1:0] ram_rdata;

  gmb_repair_shell_2p #(
      .CFG(CFG),
      .RAM_WORDS(RAM_WORDS),
      .RAM_BITS(RAM_BITS)
  ) u_shell (
      .clk(clk),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_wdata(mem_wdata),
      .mem_re(mem_re),
      .mem_raddr(mem_raddr),
      .mem_rdata(shell_rdata),
      .mem_spare_row_en(spare_row_en),
      .mem_spare_row_addr(spare_row_addr),
      .mem_spare_col_en(spare_col_en),
      .mem_spare_col_addr(spare_col_addr),
      .macro_wen(ram_wen),
      .macro_waddr(ram_waddr),
      .macro_wdata(ram_wdata),
      .macro_ren(ram_ren),
      .macro_raddr(ram_raddr),
      .macro_rdata(ram_rdata)
  );

  fakeregfile_128x64 u_ram (
      .wclk(clk),
      .wen_in(ram_wen),
      .waddr_in(ram_waddr),
      .wdata_in(ram_wdata),
      .wmask_in({RAM_BITS{1'b1}}),
      .rclk(clk),
      .ren_in(ram_ren),
      .raddr_in(ram_raddr),
      .rdata_out(ram_rdata)
  );

  // the macro model takes the same fault table as the reference
  assign u_ram.u_fakeregfile.check_en = 1'b1;
  assign u_ram.u_fakeregfile.fault_we = fault_we;
  assign u_ram.u_fakeregfile.fault_index = fault_index;
  assign u_ram.u_fakeregfile.fault_data = fault_data;
  assign u_ram.u_fakeregfile.bd_we = 1'b0;
  assign u_ram.u_fakeregfile.bd_fill = 1'b0;
  assign u_ram.u_fakeregfile.bd_clear = 1'b0;
  assign u_ram.u_fakeregfile.bd_addr = '0;
  assign u_ram.u_fakeregfile.bd_wdata = '0;

  // reference: the two-port SRAM model of the other suites, with the spares of the table
  logic [DATA_W-1:0] ref_bd_rdata;

  gmb_sram_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .READ_LATENCY(READ_LAT),
      .COL_MUX_LOG2(COL_MUX_LOG2),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .PORTS(2),
      .SCRAMBLE(CFG.scramble)
  ) u_ref (
      .clk(clk),
      .check_en(1'b1),
      .ce(mem_ce),
      .we(mem_we),
      .addr(mem_addr),
      .wdata(mem_wdata),
      .mask('1),
      .rdata(ref_rdata),
      .re(mem_re),
      .raddr(mem_raddr),
      .spare_row_en(spare_row_en),
      .spare_row_addr(spare_row_addr),
      .spare_col_en(spare_col_en),
      .spare_col_addr(spare_col_addr),
      .fault_we(fault_we),
      .fault_index(fault_index),
      .fault_data(fault_data),
      .bd_we(1'b0),
      .bd_fill(1'b0),
      .bd_clear(1'b0),
      .bd_addr('0),
      .bd_wdata('0),
      .bd_rdata(ref_bd_rdata)
  );

  // read data of both, compared in the one cycle it is valid
  logic [2:0] read_pipe;
  int unsigned mismatches;
  int unsigned reads_checked;
  int unsigned concurrent_reads;

  always @(negedge clk) begin
    if (read_pipe[READ_LAT-1]) begin
      reads_checked++;
      if ($isunknown(ref_rdata[WIDTH-1:0])) begin
        mismatches++;
        $display("ERROR case %0d: reference read data unknown at %0t", CASE_INDEX, $time);
      end else if (shell_rdata[WIDTH-1:0] !== ref_rdata[WIDTH-1:0]) begin
        mismatches++;
        if (mismatches <= 10) begin
          $display("ERROR case %0d: read data %h, reference %h at %0t", CASE_INDEX,
                   shell_rdata[WIDTH-1:0], ref_rdata[WIDTH-1:0], $time);
        end
      end
    end
    read_pipe <= {read_pipe[1:0], mem_re};
  end

  // every write reaches the macro as a whole word, each spare column a copy of its bit
  logic [RAM_BITS-1:0] write_expected;
  int unsigned writes_checked;

  always_comb begin
    write_expected = RAM_BITS'(mem_wdata[WIDTH-1:0]);
    for (int k = 0; k < int'(SPARE_COLS); k++) begin
      write_expected[WIDTH+k] = mem_wdata[spare_col_addr[k]];
    end
  end

  always @(posedge clk) begin
    if (mem_ce && mem_we) begin
      writes_checked++;
      if (mem_re) concurrent_reads++;
      if (ram_wen !== 1'b1 || ram_wdata !== write_expected) begin
        mismatches++;
        $display("ERROR case %0d: macro write %h, whole word %h at %0t", CASE_INDEX, ram_wdata,
                 write_expected, $time);
      end
    end else if (ram_wen !== 1'b0) begin
      mismatches++;
      $display("ERROR case %0d: macro write without a write at %0t", CASE_INDEX, $time);
    end
  end

  // stimulus
  `include "tb_shell_stimulus.svh"

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      mem_ce <= 1'b0;
      mem_we <= 1'b0;
      mem_re <= 1'b0;
    end
  endtask

  // a write, a read or both in one cycle; the two ports never meet on one address,
  // because what the macro does then is its own
  task automatic access (logic write, logic read, int unsigned address, int unsigned read_address,
                         logic [DATA_W-1:0] data);
    @(negedge clk);
    mem_ce <= write || pick(4) == 0;
    mem_we <= write;
    mem_addr <= ADDR_W'(address);
    mem_wdata <= data;
    mem_re <= read && !(write && read_address == address);
    mem_raddr <= ADDR_W'(read_address);
  endtask

  // Decoder faults are left out while a spare column is on, and so are couplings and port
  // disturbs driven from a replaced bit: the shell writes whole macro words, spare bits and
  // replaced bits included, where the reference keeps spare columns apart.
  task automatic choose_faults();
    gmb_fault_t fault;
    logic columns_on;
    logic replaced;
    columns_on = |spare_col_en;
    for (int unsigned index = 0; index < FAULTS; index++) hot_addr[index] = ADDR_W'(pick(DEPTH));
    for (int unsigned index = 0; index < FAULT_SLOTS; index++) begin
      fault = '0;
      if (index < FAULTS) begin
        do begin
          fault.kind   = gmb_fault_kind_e'(1 + pick(13));
          fault.addr_a = ADDR_W'(random_address());
          fault.bit_a  = BIT_IDX_W'(pick(WIDTH));
          if (SPARE_COLS > 0 && pick(2) == 1) fault.bit_a = spare_col_addr[pick(SPARE_COLS)];
          fault.addr_v = ADDR_W'(pick(DEPTH));
          fault.bit_v = BIT_IDX_W'(pick(WIDTH));
          fault.value = pick(2) == 1;
          fault.cycles = 32'(50 + pick(400));
          replaced = 1'b0;
          for (int k = 0; k < int'(SPARE_COLS); k++) begin
            replaced |= spare_col_en[k] && spare_col_addr[k] == fault.bit_a;
          end
        end while ((columns_on && fault.kind inside {FAULT_AD_ALIAS, FAULT_AD_MULTI}) ||
                   (replaced && fault.kind inside {[FAULT_CFIN_RISE : FAULT_CFID_FALL]}) ||
                   (replaced && fault.kind inside {FAULT_PORT_READ, FAULT_PORT_WRITE}) ||
                   (fault.kind inside {FAULT_AD_ALIAS, FAULT_AD_MULTI} &&
                    fault.addr_a == fault.addr_v));
        hot_addr[index] = pick(2) == 1 ? fault.addr_a : fault.addr_v;
      end
      set_fault(index, fault);
    end
  endtask

  initial begin
    int unsigned kind;
    done = 1'b0;
    phases_passed = 0;
    phases_failed = 0;
    mem_ce = 1'b0;
    mem_we = 1'b0;
    mem_addr = '0;
    mem_wdata = '0;
    mem_re = 1'b0;
    mem_raddr = '0;
    fault_we = 1'b0;
    fault_index = '0;
    fault_data = '0;
    spare_row_en = '0;
    spare_row_addr = '0;
    spare_col_en = '0;
    spare_col_addr = '0;
    read_pipe = '0;
    mismatches = 0;
    reads_checked = 0;
    writes_checked = 0;
    concurrent_reads = 0;
    wait (start);
    void'($urandom(seed * 7919 + CASE_INDEX));
    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      int unsigned earlier_mismatches;
      earlier_mismatches = mismatches;
      idle(4);
      choose_repair(phase);
      // The macro keeps writing the bits that a spare column replaces, where the reference
      // leaves them, so both are cleared of faults and written whole before the new faults.
      // A transition fault would otherwise see two different old values.
      for (int unsigned index = 0; index < FAULT_SLOTS; index++) set_fault(index, '0);
      for (int unsigned address = 0; address < DEPTH; address++) begin
        access (1'b1, 1'b0, address, 0, random_word());
      end
      choose_faults();
      if (phase == DOUBLED_PHASE) stick_spare_one();
      // spare cells hold no defined contents until written, so every word is written first
      for (int unsigned address = 0; address < DEPTH; address++) begin
        access (1'b1, 1'b0, address, 0, random_word());
      end
      // writes alone, reads alone, and a write with a read of another word
      for (int unsigned op = 0; op < OPS; op++) begin
        kind = pick(10);
        if (kind == 0) idle(1 + pick(3));
        else access (kind < 7, kind > 3, random_address(), random_address(), random_word());
      end
      idle(4);
      if (mismatches == earlier_mismatches) phases_passed++;
      else phases_failed++;
      $display(
          "case %0d phase %0d: rows %b cols %b, %0d mismatches, %0d reads (%0d beside a write) and %0d writes so far",
          CASE_INDEX, phase, spare_row_en, spare_col_en, mismatches - earlier_mismatches,
          reads_checked, concurrent_reads, writes_checked);
    end
    done = 1'b1;
  end

endmodule
