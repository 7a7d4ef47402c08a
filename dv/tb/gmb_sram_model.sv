module gmb_sram_model
  import gmb_pkg::*;
  import gmb_tb_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned READ_LATENCY = 1,
    parameter int unsigned COL_MUX_LOG2 = 0,
    parameter int unsigned SPARE_ROWS = 0,
    parameter int unsigned SPARE_COLS = 0,
    parameter int unsigned PORTS = 1,
    parameter gmb_scramble_t SCRAMBLE = '{
        row_bits: '0,
        row_sel: '{3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0},
        row_inv: '0,
        col_sel: '{2'd2, 2'd1, 2'd0},
        col_inv: '0
    }
) (
    input logic clk,
    input logic check_en,

    input logic ce,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [DATA_W-1:0] wdata,
    input logic [DATA_W-1:0] mask,
    output logic [DATA_W-1:0] rdata,

    // read port of a two-port macro, unused on a single-port one
    input logic re = 1'b0,
    input logic [ADDR_W-1:0] raddr = '0,

    input logic [SPARE_MAX-1:0] spare_row_en,
    input logic [SPARE_MAX-1:0][ROW_W-1:0] spare_row_addr,
    input logic [SPARE_MAX-1:0] spare_col_en,
    input logic [SPARE_MAX-1:0][BIT_IDX_W-1:0] spare_col_addr,

    input logic fault_we,
    input logic [FAULT_IDX_W-1:0] fault_index,
    input gmb_fault_t fault_data,

    input logic bd_we,
    input logic bd_fill,
    input logic bd_clear,
    input logic [ADDR_W-1:0] bd_addr,
    input logic [DATA_W-1:0] bd_wdata,
    output logic [DATA_W-1:0] bd_rdata
);

  localparam int unsigned COL_MUX = 1 << COL_MUX_LOG2;
  localparam bit TWO_PORT = PORTS == 2;
  localparam int unsigned SPARE_ROW_NUM = (SPARE_ROWS > 0) ? SPARE_ROWS : 1;
  localparam int unsigned SPARE_COL_NUM = (SPARE_COLS > 0) ? SPARE_COLS : 1;

  typedef logic [WIDTH-1:0] word_t;

  // storage
  word_t mem[DEPTH];
  word_t spare_row_mem[SPARE_ROW_NUM][COL_MUX];
  logic spare_col_mem[SPARE_COL_NUM][DEPTH];
  // cells where a spare row crosses a spare column
  logic spare_cross_mem[SPARE_ROW_NUM][SPARE_COL_NUM][COL_MUX];

  // stuck cells of spare storage, written by the tests through the hierarchy: entry i is
  // bits 26i+25:26i, valid, column, slot, logical address, data bit and value
  localparam int unsigned SPARE_FAULTS = 4;
  localparam int unsigned SPARE_FAULT_W = 3 + ADDR_W + BIT_IDX_W + 1;
  logic [SPARE_FAULTS-1:0][SPARE_FAULT_W-1:0] spare_faults  /* verilator public_flat_rw */ = '0;

  // fault table
  gmb_fault_t faults[FAULT_SLOTS];
  // kinds held by the table, so that an access skips the slot loops of absent kinds
  logic [2**FAULT_KIND_W-1:0] fault_kinds;
  // a cell never written counts from cycle 0
  longint unsigned retention_time[FAULT_SLOTS];

  longint unsigned cycle = 0;

  // read pipeline
  word_t read_data_q1;
  word_t read_data_q2;
  logic read_valid_q1 = 1'b0;
  logic read_valid_q2 = 1'b0;

  // contents from a 64-bit seed, the same in every simulator and in dv/env: 64-bit chunk k
  // of word a is splitmix64 of the seed and 4a + k
  function automatic logic [63:0] fill_mix(logic [63:0] seed, logic [63:0] index);
    logic [63:0] z;
    z = seed + (index + 64'd1) * 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic word_t fill_word(logic [63:0] seed, int unsigned address);
    logic [4*64-1:0] chunks;
    for (int k = 0; k < 4; k++) chunks[64*k+:64] = fill_mix(seed, 64'(4 * address + k));
    return chunks[WIDTH-1:0];
  endfunction

  // the array starts from the contents of seed 0, so that no simulator reads X before a write
  initial begin
    for (int i = 0; i < FAULT_SLOTS; i++) begin
      faults[i] = '0;
      retention_time[i] = 0;
    end
    fault_kinds = '0;
    fault_kinds[FAULT_NONE] = 1'b1;
    for (int unsigned a = 0; a < DEPTH; a++) mem[a] = fill_word(64'd0, a);
  end

  // address map
  function automatic int unsigned physical_row(int unsigned address);
    int unsigned logical_row;
    int unsigned row;
    logical_row = address >> COL_MUX_LOG2;
    row = logical_row;
    for (int j = 0; j < int'(SCRAMBLE.row_bits); j++) begin
      row[SCRAMBLE.row_sel[j]] = logical_row[j] ^ SCRAMBLE.row_inv[j];
    end
    return row;
  endfunction

  function automatic int spare_row_hit(int unsigned address);
    int unsigned row;
    row = physical_row(address);
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      if (spare_row_en[k] === 1'b1 && spare_row_addr[k] == row) return k;
    end
    return -1;
  endfunction

  // the loops over every data bit of an access run only while a spare column is on
  function automatic bit spare_col_on();
    for (int k = 0; k < int'(SPARE_COLS); k++) begin
      if (spare_col_en[k] === 1'b1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int spare_col_hit(int unsigned bit_index);
    for (int k = 0; k < int'(SPARE_COLS); k++) begin
      if (spare_col_en[k] === 1'b1 && spare_col_addr[k] == bit_index) return k;
    end
    return -1;
  endfunction

  // a spare row cell is named by its slot, the logical column of the address and the bit, a
  // spare column cell by its slot and the logical address; crossing cells have no faults
  task automatic force_spare(int unsigned address, int row_slot, bit column, inout word_t data);
    logic [SPARE_FAULT_W-1:0] entry;
    int unsigned slot;
    int unsigned entry_addr;
    int unsigned entry_bit;
    if (spare_faults == '0) return;
    for (int i = 0; i < SPARE_FAULTS; i++) begin
      entry = spare_faults[i];
      slot = int'(entry[SPARE_FAULT_W-3]);
      entry_addr = int'(entry[SPARE_FAULT_W-4-:ADDR_W]);
      entry_bit = int'(entry[BIT_IDX_W:1]);
      if (entry[SPARE_FAULT_W-1] !== 1'b1 || entry[SPARE_FAULT_W-2] !== column || entry_bit >= WIDTH)
        continue;
      if (!column && row_slot == int'(slot) &&
          (entry_addr & (COL_MUX - 1)) == (address & (COL_MUX - 1))) begin
        data[entry_bit] = entry[0];
      end
      if (column && spare_col_hit(entry_bit) == int'(slot) && entry_addr == address) begin
        data[entry_bit] = entry[0];
      end
    end
  endtask

  function automatic bit cell_replaced(int unsigned address, int unsigned bit_index);
    return spare_row_hit(address) >= 0 || spare_col_hit(bit_index) >= 0;
  endfunction

  function automatic bit fault_at(int unsigned address);
    if ((fault_kinds & ~(1 << FAULT_NONE)) == '0) return 1'b0;
    for (int i = 0; i < FAULT_SLOTS; i++) begin
      if (faults[i].kind != FAULT_NONE && faults[i].addr_a == address) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned decode(int unsigned address);
    if (!fault_kinds[FAULT_AD_ALIAS]) return address;
    for (int i = 0; i < FAULT_SLOTS; i++) begin
      if (faults[i].kind == FAULT_AD_ALIAS && faults[i].addr_a == address) return faults[i].addr_v;
    end
    return address;
  endfunction

  // stuck-at cells hold their value whatever a write or a coupling does
  task automatic force_stuck();
    if (!fault_kinds[FAULT_STUCK]) return;
    for (int i = 0; i < FAULT_SLOTS; i++) begin
      if (faults[i].kind == FAULT_STUCK && faults[i].addr_a < DEPTH && faults[i].bit_a < WIDTH) begin
        mem[faults[i].addr_a][faults[i].bit_a] = faults[i].value;
      end
    end
  endtask

  task automatic disturb_victim(int unsigned slot);
    int unsigned victim;
    int unsigned victim_bit;
    victim = faults[slot].addr_v;
    victim_bit = faults[slot].bit_v;
    if (victim >= DEPTH || victim_bit >= WIDTH || cell_replaced(victim, victim_bit)) return;
    case (faults[slot].kind)
      FAULT_CFIN_RISE, FAULT_CFIN_FALL: mem[victim][victim_bit] = ~mem[victim][victim_bit];
      default: mem[victim][victim_bit] = faults[slot].value;
    endcase
  endtask

  task automatic write_word(int unsigned target, word_t data, word_t enable);
    logic old_bit;
    logic new_bit;
    if (target >= DEPTH) return;
    if (!fault_at(target)) begin
      mem[target] = (mem[target] & ~enable) | (data & enable);
      return;
    end
    for (int unsigned b = 0; b < WIDTH; b++) begin
      if (enable[b] !== 1'b1) continue;
      old_bit = mem[target][b];
      new_bit = data[b];
      for (int i = 0; i < FAULT_SLOTS; i++) begin
        if (faults[i].addr_a != target || faults[i].bit_a != b) continue;
        if (faults[i].kind == FAULT_TRANS_UP && old_bit === 1'b0 && new_bit === 1'b1)
          new_bit = 1'b0;
        if (faults[i].kind == FAULT_TRANS_DOWN && old_bit === 1'b1 && new_bit === 1'b0)
          new_bit = 1'b1;
      end
      for (int i = 0; i < FAULT_SLOTS; i++) begin
        if (faults[i].kind == FAULT_STUCK && faults[i].addr_a == target && faults[i].bit_a == b) begin
          new_bit = faults[i].value;
        end
      end
      mem[target][b] = new_bit;
      for (int i = 0; i < FAULT_SLOTS; i++) begin
        if (faults[i].addr_a != target || faults[i].bit_a != b) continue;
        case (faults[i].kind)
          FAULT_RETENTION: retention_time[i] = cycle;
          FAULT_CFIN_RISE, FAULT_CFID_RISE: begin
            if (old_bit === 1'b0 && new_bit === 1'b1) disturb_victim(i);
          end
          FAULT_CFIN_FALL, FAULT_CFID_FALL: begin
            if (old_bit === 1'b1 && new_bit === 1'b0) disturb_victim(i);
          end
          default: ;
        endcase
      end
      force_stuck();
    end
  endtask

  task automatic write_access(int unsigned address, word_t data, word_t enable);
    int row_slot;
    int col_slot;
    word_t core_enable;
    row_slot = spare_row_hit(address);
    if (row_slot >= 0) begin
      spare_row_mem[row_slot][address&(COL_MUX-1)] =
          (spare_row_mem[row_slot][address&(COL_MUX-1)] & ~enable) | (data & enable);
      // a data bit under a spare column lies where the spare row crosses it
      if (!spare_col_on()) return;
      for (int unsigned b = 0; b < WIDTH; b++) begin
        col_slot = spare_col_hit(b);
        if (col_slot >= 0 && enable[b] === 1'b1) begin
          spare_cross_mem[row_slot][col_slot][address&(COL_MUX-1)] = data[b];
        end
      end
      return;
    end

    core_enable = enable;
    if (spare_col_on()) begin
      for (int unsigned b = 0; b < WIDTH; b++) begin
        col_slot = spare_col_hit(b);
        if (col_slot >= 0) begin
          if (enable[b] === 1'b1) spare_col_mem[col_slot][address] = data[b];
          core_enable[b] = 1'b0;
        end
      end
    end
    write_word(decode(address), data, core_enable);
    for (int i = 0; i < FAULT_SLOTS && fault_kinds[FAULT_AD_MULTI]; i++) begin
      if (faults[i].kind == FAULT_AD_MULTI && faults[i].addr_a == address) begin
        write_word(faults[i].addr_v, data, core_enable);
      end
    end
  endtask

  task automatic read_access(int unsigned address, output word_t data);
    int row_slot;
    int col_slot;
    int unsigned target;
    int unsigned b;
    row_slot = spare_row_hit(address);
    if (row_slot >= 0) begin
      data = spare_row_mem[row_slot][address&(COL_MUX-1)];
      force_spare(address, row_slot, 1'b0, data);
      if (!spare_col_on()) return;
      for (b = 0; b < WIDTH; b++) begin
        col_slot = spare_col_hit(b);
        if (col_slot >= 0) data[b] = spare_cross_mem[row_slot][col_slot][address&(COL_MUX-1)];
      end
      return;
    end

    target = decode(address);
    if (target >= DEPTH) begin
      data = 'x;
      return;
    end
    for (int i = 0; i < FAULT_SLOTS && fault_kinds[FAULT_RETENTION]; i++) begin
      if (faults[i].kind == FAULT_RETENTION && faults[i].addr_a == target &&
          faults[i].bit_a < WIDTH && cycle - retention_time[i] > longint'(faults[i].cycles)) begin
        mem[target][faults[i].bit_a] = faults[i].value;
      end
    end
    force_stuck();
    for (int i = 0; i < FAULT_SLOTS && fault_kinds[FAULT_READ_DESTR]; i++) begin
      b = faults[i].bit_a;
      if (faults[i].kind == FAULT_READ_DESTR && faults[i].addr_a == target && b < WIDTH) begin
        mem[target][b] = ~mem[target][b];
      end
    end
    force_stuck();
    data = mem[target];
    if (spare_col_on()) begin
      for (b = 0; b < WIDTH; b++) begin
        col_slot = spare_col_hit(b);
        if (col_slot >= 0) data[b] = spare_col_mem[col_slot][address];
      end
    end
    force_spare(address, -1, 1'b1, data);
  endtask

  // port interaction faults of a cycle with a write and a read of another word, after the
  // write: kind 12 inverts a bit of the read word, kind 13 a stored bit of the word read
  task automatic port_disturb(int unsigned write_address, word_t enable, int unsigned read_address,
                              inout word_t data);
    int unsigned victim;
    int unsigned victim_bit;
    if (!fault_kinds[FAULT_PORT_READ] && !fault_kinds[FAULT_PORT_WRITE]) return;
    for (int i = 0; i < FAULT_SLOTS; i++) begin
      if (faults[i].kind != FAULT_PORT_READ && faults[i].kind != FAULT_PORT_WRITE) continue;
      victim = faults[i].addr_v;
      victim_bit = faults[i].bit_v;
      if (faults[i].addr_a == victim || faults[i].addr_a != write_address || victim != read_address)
        continue;
      if (faults[i].bit_a >= WIDTH || victim_bit >= WIDTH || enable[faults[i].bit_a] !== 1'b1)
        continue;
      if (cell_replaced(faults[i].addr_a, faults[i].bit_a) || cell_replaced(victim, victim_bit))
        continue;
      if (faults[i].kind == FAULT_PORT_READ) data[victim_bit] = ~data[victim_bit];
      else mem[victim][victim_bit] = ~mem[victim][victim_bit];
    end
    force_stuck();
  endtask

  // testbench access, then the macro port
  always @(posedge clk) begin
    word_t read_word;
    bit write_on;
    bit read_on;
    if (fault_we) begin
      faults[fault_index] = fault_data;
      retention_time[fault_index] = 0;
      fault_kinds = '0;
      for (int i = 0; i < FAULT_SLOTS; i++) begin
        if (!$isunknown(faults[i].kind)) fault_kinds[faults[i].kind] = 1'b1;
      end
    end
    if (bd_clear) begin
      for (int unsigned a = 0; a < DEPTH; a++) mem[a] = 'x;
      for (int k = 0; k < SPARE_ROW_NUM; k++) begin
        for (int c = 0; c < COL_MUX; c++) spare_row_mem[k][c] = 'x;
      end
      for (int k = 0; k < SPARE_COL_NUM; k++) begin
        for (int unsigned a = 0; a < DEPTH; a++) spare_col_mem[k][a] = 1'bx;
      end
      for (int k = 0; k < SPARE_ROW_NUM; k++) begin
        for (int j = 0; j < SPARE_COL_NUM; j++) begin
          for (int c = 0; c < COL_MUX; c++) spare_cross_mem[k][j][c] = 1'bx;
        end
      end
    end else if (bd_fill && bd_we) begin
      for (int unsigned a = 0; a < DEPTH; a++) mem[a] = fill_word(bd_wdata[63:0], a);
    end else if (bd_fill) begin
      for (int unsigned a = 0; a < DEPTH; a++) mem[a] = bd_wdata[WIDTH-1:0];
    end else if (bd_we && bd_addr < DEPTH) begin
      mem[bd_addr] = bd_wdata[WIDTH-1:0];
    end

    cycle <= cycle + 1;
    read_valid_q1 <= 1'b0;
    if (TWO_PORT) begin
      write_on = ce === 1'b1 && we === 1'b1 && addr < DEPTH;
      read_on  = re === 1'b1 && raddr < DEPTH;
      // the read is taken from the contents before the edge, so it goes first
      if (read_on && !(write_on && raddr == addr)) read_access(raddr, read_word);
      else read_word = 'x;
      if (write_on) write_access(addr, wdata[WIDTH-1:0], mask[WIDTH-1:0]);
      if (read_on && write_on && raddr != addr)
        port_disturb(addr, mask[WIDTH-1:0], raddr, read_word);
      if (re === 1'b1) begin
        read_data_q1  <= read_word;
        read_valid_q1 <= 1'b1;
      end
    end else if (ce === 1'b1 && addr < DEPTH) begin
      if (we === 1'b1) begin
        write_access(addr, wdata[WIDTH-1:0], mask[WIDTH-1:0]);
      end else if (we === 1'b0) begin
        read_access(addr, read_word);
        read_data_q1  <= read_word;
        read_valid_q1 <= 1'b1;
      end
    end else if (ce === 1'b1 && we !== 1'b1) begin
      read_data_q1  <= 'x;
      read_valid_q1 <= 1'b1;
    end
    read_data_q2  <= read_data_q1;
    read_valid_q2 <= read_valid_q1;
  end

  always_comb begin
    rdata = '0;
    if (READ_LATENCY == 1) rdata[WIDTH-1:0] = read_valid_q1 ? read_data_q1 : 'x;
    else rdata[WIDTH-1:0] = read_valid_q2 ? read_data_q2 : 'x;
  end

  always_comb begin
    bd_rdata = '0;
    bd_rdata[WIDTH-1:0] = (bd_addr < DEPTH) ? mem[bd_addr] : 'x;
  end

  // pin checks
  assert property (@(posedge clk) disable iff (!check_en) !$isunknown(ce))
  else $error("%m: X on ce");

  assert property (@(posedge clk) disable iff (!check_en) ce |-> !$isunknown(we))
  else $error("%m: X on we");

  // the write port of a two-port macro ignores its address without we
  logic addr_used;
  assign addr_used = TWO_PORT ? ce && we : ce;

  assert property (@(posedge clk) disable iff (!check_en) addr_used |-> !$isunknown(addr))
  else $error("%m: X on addr");

  assert property (@(posedge clk) disable iff (!check_en) addr_used |-> addr < DEPTH)
  else $error("%m: address %0d out of range (depth %0d)", addr, DEPTH);

  assert property (@(posedge clk) disable iff (!check_en) ce && we |-> !$isunknown(mask[WIDTH-1:0]))
  else $error("%m: X on mask");

  if (TWO_PORT) begin : g_read_port_check
    assert property (@(posedge clk) disable iff (!check_en) !$isunknown(re))
    else $error("%m: X on re");

    assert property (@(posedge clk) disable iff (!check_en) re |-> !$isunknown(raddr))
    else $error("%m: X on raddr");

    assert property (@(posedge clk) disable iff (!check_en) re |-> raddr < DEPTH)
    else $error("%m: read address %0d out of range (depth %0d)", raddr, DEPTH);
  end

  for (genvar k = 0; k < SPARE_MAX; k++) begin : g_spare_check
    if (k >= SPARE_ROWS) begin : g_row
      assert property (@(posedge clk) disable iff (!check_en) spare_row_en[k] !== 1'b1)
      else $error("%m: spare row %0d enabled but not fitted", k);
    end
    if (k >= SPARE_COLS) begin : g_col
      assert property (@(posedge clk) disable iff (!check_en) spare_col_en[k] !== 1'b1)
      else $error("%m: spare column %0d enabled but not fitted", k);
    end
  end

endmodule
