// verilog_syntax: parse-as-module-body
logic [ADDR_W-1:0] hot_addr[FAULTS];

function automatic int unsigned pick(int unsigned range);
  return (range == 0) ? 0 : ($urandom() % range);
endfunction

function automatic logic [DATA_W-1:0] random_word();
  logic [DATA_W-1:0] word;
  for (int k = 0; k < DATA_W; k += 32) word[k+:32] = $urandom();
  return word;
endfunction

task automatic set_fault(int unsigned index, gmb_fault_t fault);
  @(negedge clk);
  fault_we <= 1'b1;
  fault_index <= FAULT_IDX_W'(index);
  fault_data <= fault;
  @(negedge clk);
  fault_we <= 1'b0;
endtask

// a spare row for a set of distinct physical rows, a spare column for distinct bits
task automatic choose_repair(int unsigned phase);
  int unsigned value;
  spare_row_en   <= '0;
  spare_row_addr <= '0;
  spare_col_en   <= '0;
  spare_col_addr <= '0;
  @(negedge clk);
  for (int k = 0; k < int'(SPARE_ROWS); k++) begin
    do value = pick(ROWS); while (k == 1 && spare_row_addr[0] == ROW_W'(value));
    spare_row_addr[k] <= ROW_W'(value);
    spare_row_en[k]   <= (phase == 1) || (phase == DOUBLED_PHASE) || (phase > 1 && pick(10) < 6);
    @(negedge clk);
  end
  for (int k = 0; k < int'(SPARE_COLS); k++) begin
    do value = pick(WIDTH); while (k == 1 && spare_col_addr[0] == BIT_IDX_W'(value));
    spare_col_addr[k] <= BIT_IDX_W'(value);
    spare_col_en[k]   <= (phase == 1) || (phase == DOUBLED_PHASE) || (phase > 1 && pick(10) < 6);
    @(negedge clk);
  end
  if (phase == DOUBLED_PHASE) begin
    spare_row_addr[1] <= spare_row_addr[0];
    spare_col_addr[1] <= spare_col_addr[0];
    @(negedge clk);
  end
endtask

// Stuck cells in the macro words of spare row 1 and the macro bit of spare column 1,
// which the reference does not hold. Spare 0 is used where both name one row or bit,
// so neither may reach the read data.
task automatic stick_spare_one();
  gmb_fault_t fault;
  if (SPARE_ROWS == 2) begin
    for (int unsigned column = 0; column < (1 << COL_MUX_LOG2); column++) begin
      fault = '0;
      fault.kind = FAULT_STUCK;
      fault.addr_a = ADDR_W'(DEPTH + (1 << COL_MUX_LOG2) + column);
      fault.bit_a = BIT_IDX_W'(pick(WIDTH));
      fault.value = pick(2) == 1;
      set_fault(FAULTS + column, fault);
    end
  end
  if (SPARE_COLS == 2) begin
    for (int unsigned index = 0; index < 2; index++) begin
      fault = '0;
      fault.kind = FAULT_STUCK;
      fault.addr_a = hot_addr[index];
      fault.bit_a = BIT_IDX_W'(WIDTH + 1);
      fault.value = pick(2) == 1;
      set_fault(FAULT_SLOTS - 1 - index, fault);
    end
  end
endtask

function automatic int unsigned physical_row(int unsigned logical_row);
  int unsigned row;
  row = logical_row;
  for (int j = 0; j < int'(CFG.scramble.row_bits); j++) begin
    row[CFG.scramble.row_sel[j]] = logical_row[j] ^ CFG.scramble.row_inv[j];
  end
  return row;
endfunction

// a quarter of the accesses go to faulty cells, a quarter to rows that a spare may replace
function automatic int unsigned random_address();
  int unsigned choice;
  int unsigned slot;
  choice = pick(4);
  if (choice == 0) return int'(hot_addr[pick(FAULTS)]);
  if (choice == 1 && SPARE_ROWS > 0) begin
    slot = pick(SPARE_ROWS);
    for (int unsigned row = 0; row < ROWS; row++) begin
      if (ROW_W'(physical_row(row)) == spare_row_addr[slot]) begin
        return (row << COL_MUX_LOG2) + pick(1 << COL_MUX_LOG2);
      end
    end
  end
  return pick(DEPTH);
endfunction
