module gmb_fuse_ctrl
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter int unsigned NUM_CTRLS = 1,
    parameter gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = '0,
    parameter int unsigned LINK_STAGES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CTRLS-1:0] func_rst_n,

    input  gmb_fuse_cmd_e    access_fuse_cmd,
    output gmb_fuse_status_t fuse_access_status,

    output logic fuse_rd_req,
    output logic [FUSE_ADDR_W-1:0] fuse_rd_addr,
    input logic fuse_rd_ack,
    input logic [FUSE_DATA_W-1:0] fuse_rd_data,
    output logic fuse_pgm_req,
    output logic [FUSE_ADDR_W-1:0] fuse_pgm_addr,
    output logic [FUSE_BIT_W-1:0] fuse_pgm_bit,
    input logic fuse_pgm_ack,

    output logic [NUM_MACROS-1:0] fuse_wrap_shift,
    output logic [NUM_MACROS-1:0] fuse_wrap_capture,
    output logic [NUM_MACROS-1:0] fuse_wrap_update,
    output logic [NUM_MACROS-1:0] fuse_wrap_update_all,
    output logic [NUM_MACROS-1:0] fuse_wrap_si,
    input gmb_link_up_t [NUM_MACROS-1:0] wrap_fuse_link
);

  localparam int unsigned ROW_SLOT_W = 1 + ROW_W;
  localparam int unsigned COL_SLOT_W = 1 + BIT_IDX_W;
  localparam int unsigned SLOT_BIT_W = $clog2(ROW_SLOT_W + 1);
  // the slot register covers every value of its bit index
  localparam int unsigned SLOT_BITS = 1 << SLOT_BIT_W;
  localparam int unsigned RESERVED_LSB = ROW_SLOT_W;
  localparam int unsigned PARITY_BIT = FUSE_DATA_W - 1;

  // One shift every STEP cycles: the strobe travels down the link and the wrapper's down
  // stage, the segment's serial output comes back up and is registered as the next
  // segment's serial input.
  localparam int unsigned STEP = 2 * LINK_STAGES + 3;
  // an update reaches the loaded flags of the status 2 x LINK_STAGES + 5 cycles later
  localparam int unsigned SETTLE = 2 * LINK_STAGES + 6;
  localparam int unsigned WAIT_W = $clog2(SETTLE + 1);
  // a controller counts as not loaded until its released reset has crossed the up link
  localparam int unsigned FUNC_SETTLE_STAGES = LINK_STAGES + 3;

  // chain layout from the table
  function automatic bit has_spares(int unsigned macro);
    return (MACRO_CFG[macro].spare_rows != '0) || (MACRO_CFG[macro].spare_cols != '0);
  endfunction

  function automatic int unsigned record_count();
    int unsigned count = 0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      count += int'(MACRO_CFG[macro].spare_rows) + int'(MACRO_CFG[macro].spare_cols);
    end
    return count;
  endfunction

  function automatic logic [FUSE_WORDS-1:0] record_is_col();
    logic [FUSE_WORDS-1:0] is_col = '0;
    int unsigned record = 0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      record += int'(MACRO_CFG[macro].spare_rows);
      for (int col = 0; col < int'(MACRO_CFG[macro].spare_cols); col++) begin
        if (record < FUSE_WORDS) begin
          is_col[record] = 1'b1;
        end
        record++;
      end
    end
    return is_col;
  endfunction

  function automatic int unsigned first_segment();
    for (int macro = int'(NUM_MACROS) - 1; macro >= 0; macro--) begin
      if (has_spares(macro)) begin
        first_segment = macro;
      end
    end
  endfunction

  function automatic int unsigned last_segment();
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (has_spares(macro)) begin
        last_segment = macro;
      end
    end
  endfunction

  function automatic int unsigned previous_segment(int unsigned own);
    previous_segment = own;
    for (int unsigned macro = 0; macro < own; macro++) begin
      if (has_spares(macro)) begin
        previous_segment = macro;
      end
    end
  endfunction

  function automatic logic [NUM_CTRLS-1:0] ctrl_with_segments();
    logic [NUM_CTRLS-1:0] mask = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (has_spares(macro)) begin
        mask[int'(MACRO_CFG[macro].ctrl)] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [FUSE_COUNT_W-1:0] count_up(logic [FUSE_COUNT_W-1:0] count);
    return (&count) ? count : count + 1'b1;
  endfunction

  localparam int unsigned RECORDS = record_count();
  localparam logic [FUSE_WORDS-1:0] RECORD_IS_COL = record_is_col();
  localparam int unsigned FIRST_SEG = first_segment();
  localparam int unsigned LAST_SEG = last_segment();
  localparam logic [NUM_CTRLS-1:0] CTRL_SEG = ctrl_with_segments();
  localparam logic [FUSE_ADDR_W-1:0] RECORD_LAST = FUSE_ADDR_W'(RECORDS - 1);

  if (RECORDS + 1 > FUSE_WORDS) begin : g_image_too_large
    $error("the fuse image needs %0d words, the eFuse block has %0d", RECORDS + 1, FUSE_WORDS);
  end

  typedef enum logic [3:0] {
    FUSE_SETTLE,
    FUSE_IDLE,
    FUSE_MARKER_READ,
    FUSE_MARKER_CHECK,
    FUSE_MARKER_PGM,
    FUSE_CAPTURE,
    FUSE_SHIFT,
    FUSE_RECORD_READ,
    FUSE_RECORD_CHECK,
    FUSE_RECORD_PGM,
    FUSE_UPDATE
  } fuse_state_e;

  fuse_state_e state_q;
  fuse_state_e state_d;
  gmb_fuse_cmd_e op_q;
  gmb_fuse_cmd_e cmd_q;
  logic load_all_q;
  logic [WAIT_W-1:0] wait_q;
  logic [FUSE_ADDR_W-1:0] record_q;
  logic [SLOT_BIT_W-1:0] slot_bit_q;
  logic [SLOT_BITS-1:0] slot_q;
  logic [FUSE_DATA_W-1:0] wanted;
  logic [FUSE_DATA_W-1:0] wanted_q;

  logic [FUSE_DATA_W-1:0] port_rdata;

  logic [NUM_CTRLS-1:0] func_settled;
  logic [NUM_CTRLS-1:0] ctrl_not_loaded;
  logic [NUM_CTRLS-1:0] ctrl_wait_q;
  logic [NUM_CTRLS-1:0] ctrl_free;
  logic need_load_q;
  logic chain_clear_q;
  logic [NUM_CTRLS-1:0] soft_ok;
  logic loaded_q;

  logic marker_q;
  logic parity_err_q;
  logic conflict_q;
  logic verify_err_q;
  logic [FUSE_COUNT_W-1:0] programmed_q;
  logic [FUSE_COUNT_W-1:0] conflicts_q;
  logic [FUSE_COUNT_W-1:0] mismatches_q;
  logic [FUSE_COUNT_W-1:0] parity_errors_q;

  logic start_load;
  logic start_cmd;
  logic record_step;
  logic record_col_q;
  logic record_col_next_q;
  logic [SLOT_BIT_W-1:0] slot_width;
  logic step_fire;
  logic shift_fire;
  logic shift_done;
  logic capture_fire;
  logic update_fire;
  logic port_read_done;
  logic pgm_done;
  logic pgm_idle;
  logic [FUSE_ADDR_W-1:0] port_addr;
  logic chain_so;
  logic image_bit;
  logic marker_found;
  logic marker_blank;
  logic record_ok;
  logic record_match;
  logic record_blank;
  logic [ROW_SLOT_W-1:0] record_slot;
  logic last_record;
  logic read_enter;
  logic pgm_enter;
  logic read_enter_q;
  logic pgm_enter_q;
  logic [FUSE_DATA_W-1:0] pgm_word;

  // loaded flags of the segments, per controller
  for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_func_settle
    gmb_reset_sync #(
        .STAGES(FUNC_SETTLE_STAGES)
    ) u_func_settle (
        .clk(clk),
        .rst_n(func_rst_n[ctrl]),
        .sync_rst_n(func_settled[ctrl])
    );
  end

  always_comb begin
    ctrl_not_loaded = '0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      if (has_spares(macro) && !wrap_fuse_link[macro].repair_loaded) begin
        ctrl_not_loaded[int'(MACRO_CFG[macro].ctrl)] = 1'b1;
      end
    end
  end

  // The reset inputs change asynchronously when asserted, so need_load_q and loaded_q
  // take them one register later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_wait_q <= '0;
      need_load_q <= 1'b0;
      loaded_q <= 1'b0;
    end else begin
      ctrl_wait_q <= CTRL_SEG & (ctrl_not_loaded | ~func_settled);
      need_load_q <= |(ctrl_wait_q & ctrl_free);
      loaded_q <= ~|ctrl_wait_q;
    end
  end

  // commands wait here until the pending load has run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= FUSE_CMD_NONE;
    end else if (access_fuse_cmd != FUSE_CMD_NONE) begin
      cmd_q <= access_fuse_cmd;
    end else if (start_cmd) begin
      cmd_q <= FUSE_CMD_NONE;
    end
  end

  assign start_load = (state_q == FUSE_IDLE) && need_load_q;
  assign start_cmd = (state_q == FUSE_IDLE) && !need_load_q && !(|(ctrl_wait_q & ctrl_free)) &&
      (cmd_q != FUSE_CMD_NONE);

  // Controllers out of reset. A soft repair updates only the controllers that were loaded
  // and out of reset from its start until the update. The capture of a segment in reset
  // holds no repair, and that controller is reloaded from the fuses afterwards instead.
  for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_func_held
    logic free_q;
    logic soft_ok_q;

    always_ff @(posedge clk or negedge func_rst_n[ctrl]) begin
      if (!func_rst_n[ctrl]) begin
        free_q <= 1'b0;
        soft_ok_q <= 1'b0;
      end else begin
        free_q <= 1'b1;
        if (start_cmd) begin
          soft_ok_q <= !ctrl_wait_q[ctrl];
        end
      end
    end

    assign ctrl_free[ctrl] = free_q;
    assign soft_ok[ctrl]   = soft_ok_q;
  end

  // record under work
  assign slot_width = record_col_q ? SLOT_BIT_W'(COL_SLOT_W) : SLOT_BIT_W'(ROW_SLOT_W);
  assign last_record = (record_q == '0);

  assign step_fire = ((state_q == FUSE_SHIFT) || (state_q == FUSE_CAPTURE)) && (wait_q == '0);
  assign shift_fire = step_fire && (state_q == FUSE_SHIFT) && (slot_bit_q != slot_width);
  assign shift_done = step_fire && (state_q == FUSE_SHIFT) && (slot_bit_q == slot_width);
  assign capture_fire = (state_q == FUSE_CAPTURE) && (wait_q == '0) && (slot_bit_q == '0);
  assign update_fire = (state_q == FUSE_UPDATE);

  assign chain_so = wrap_fuse_link[LAST_SEG].repair_so;
  assign image_bit = (op_q == FUSE_CMD_LOAD) && marker_q && slot_q[slot_bit_q];

  assign pgm_done = ((state_q == FUSE_MARKER_PGM) || (state_q == FUSE_RECORD_PGM)) && pgm_idle &&
      !pgm_enter_q;

  // words read back
  assign marker_found = (port_rdata == FUSE_MARKER);
  assign marker_blank = (port_rdata == '0);
  assign record_ok = !(^port_rdata) && (port_rdata[PARITY_BIT-1:RESERVED_LSB] == '0);
  assign record_match = (port_rdata == wanted_q);
  assign record_blank = (port_rdata == '0);

  always_comb begin
    record_slot = '0;
    if (record_ok && port_rdata[0]) begin
      record_slot = record_col_q ? ROW_SLOT_W'(port_rdata[COL_SLOT_W-1:0]) : port_rdata[ROW_SLOT_W-1:0];
    end
  end

  // the record that the shifted-out slot asks for
  always_comb begin
    wanted = '0;
    if (slot_q[0]) begin
      wanted[ROW_SLOT_W-1:0] = record_col_q ? ROW_SLOT_W'(slot_q[COL_SLOT_W-1:0]) : slot_q[ROW_SLOT_W-1:0];
    end
    wanted[PARITY_BIT] = ^wanted[PARITY_BIT-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wanted_q <= '0;
    end else begin
      wanted_q <= wanted;
    end
  end

  // sequence
  always_comb begin
    state_d = state_q;
    case (state_q)
      FUSE_SETTLE: begin
        if (wait_q == '0) begin
          state_d = FUSE_IDLE;
        end
      end
      FUSE_IDLE: begin
        if (start_load) begin
          state_d = FUSE_MARKER_READ;
        end else if (start_cmd) begin
          state_d = (cmd_q == FUSE_CMD_SOFT) ? FUSE_CAPTURE : FUSE_MARKER_READ;
        end
      end
      FUSE_MARKER_READ: begin
        if (port_read_done) begin
          state_d = FUSE_MARKER_CHECK;
        end
      end
      FUSE_MARKER_CHECK: begin
        case (op_q)
          FUSE_CMD_LOAD: begin
            if (marker_found) begin
              state_d = (RECORDS == 0) ? FUSE_UPDATE : FUSE_RECORD_READ;
            end else begin
              state_d = ((RECORDS == 0) || chain_clear_q) ? FUSE_UPDATE : FUSE_SHIFT;
            end
          end
          FUSE_CMD_PROGRAM: begin
            if (marker_blank) begin
              state_d = FUSE_MARKER_PGM;
            end else begin
              state_d = marker_found ? FUSE_CAPTURE : FUSE_IDLE;
            end
          end
          default: state_d = FUSE_CAPTURE;
        endcase
      end
      FUSE_MARKER_PGM: begin
        if (pgm_done) begin
          state_d = FUSE_CAPTURE;
        end
      end
      FUSE_CAPTURE: begin
        if (step_fire && !capture_fire) begin
          if (op_q == FUSE_CMD_SOFT) begin
            state_d = FUSE_UPDATE;
          end else begin
            state_d = (RECORDS == 0) ? FUSE_IDLE : FUSE_SHIFT;
          end
        end
      end
      FUSE_SHIFT: begin
        if (shift_done) begin
          if (op_q != FUSE_CMD_LOAD) begin
            state_d = FUSE_RECORD_READ;
          end else if (last_record) begin
            state_d = FUSE_UPDATE;
          end else begin
            state_d = marker_q ? FUSE_RECORD_READ : FUSE_SHIFT;
          end
        end
      end
      FUSE_RECORD_READ: begin
        if (port_read_done) begin
          state_d = FUSE_RECORD_CHECK;
        end
      end
      FUSE_RECORD_CHECK: begin
        if (op_q == FUSE_CMD_LOAD) begin
          state_d = FUSE_SHIFT;
        end else if ((op_q == FUSE_CMD_PROGRAM) && !record_match && record_blank) begin
          state_d = FUSE_RECORD_PGM;
        end else begin
          state_d = last_record ? FUSE_IDLE : FUSE_SHIFT;
        end
      end
      FUSE_RECORD_PGM: begin
        if (pgm_done) begin
          state_d = last_record ? FUSE_IDLE : FUSE_SHIFT;
        end
      end
      FUSE_UPDATE: state_d = FUSE_SETTLE;
      default: state_d = FUSE_SETTLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FUSE_SETTLE;
    end else begin
      state_q <= state_d;
    end
  end

  // operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= FUSE_CMD_NONE;
      load_all_q <= 1'b0;
    end else if (start_load) begin
      op_q <= FUSE_CMD_LOAD;
      load_all_q <= 1'b0;
    end else if (start_cmd) begin
      op_q <= cmd_q;
      load_all_q <= (cmd_q == FUSE_CMD_LOAD);
    end
  end

  // Step timing. The capture state runs two steps: the capture itself, then the wait
  // before the first bit can be sampled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= WAIT_W'(SETTLE - 1);
      slot_bit_q <= '0;
    end else if (state_d != state_q) begin
      wait_q <= (state_d == FUSE_SETTLE) ? WAIT_W'(SETTLE - 1) : '0;
      slot_bit_q <= '0;
    end else if (shift_done) begin
      wait_q <= '0;
      slot_bit_q <= '0;
    end else if (step_fire) begin
      wait_q <= WAIT_W'(STEP - 1);
      slot_bit_q <= slot_bit_q + 1'b1;
    end else if (wait_q != '0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  // record index, counting down the chain from its far end
  assign record_step = ((state_d == FUSE_SHIFT) && (state_q != FUSE_SHIFT) &&
                        (op_q != FUSE_CMD_LOAD) && (state_q != FUSE_CAPTURE)) ||
      (shift_done && (op_q == FUSE_CMD_LOAD) && !last_record);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (start_load || start_cmd) begin
      record_q <= RECORD_LAST;
    end else if (record_step) begin
      record_q <= record_q - 1'b1;
    end
  end

  // The column flag of the record is a register, and so is the flag of the record below
  // it, so the step decode and the shift strobe do not wait for the table lookup. Two
  // steps of the record index are always many cycles apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_col_q <= RECORD_IS_COL[0];
      record_col_next_q <= RECORD_IS_COL[FUSE_WORDS-1];
    end else begin
      record_col_next_q <= RECORD_IS_COL[record_q-1'b1];
      if (start_load || start_cmd) begin
        record_col_q <= RECORD_IS_COL[RECORD_LAST];
      end else if (record_step) begin
        record_col_q <= record_col_next_q;
      end
    end
  end

  // Every shift stage is 0 after rst_n and after a load without the marker. A load that
  // finds no marker then skips the shifts, so the power-on load of a blank eFuse block
  // ends within a few link delays.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_clear_q <= 1'b1;
    end else if (shift_fire || capture_fire) begin
      chain_clear_q <= 1'b0;
    end else if (update_fire && (op_q == FUSE_CMD_LOAD) && !marker_q) begin
      chain_clear_q <= 1'b1;
    end
  end

  // slot bits in and out of the chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if ((state_q == FUSE_RECORD_CHECK) && (op_q == FUSE_CMD_LOAD)) begin
      slot_q <= SLOT_BITS'(record_slot);
    end else if (shift_fire) begin
      slot_q[slot_bit_q] <= chain_so;
    end
  end

  // eFuse port
  assign read_enter = (state_d != state_q) &&
      ((state_d == FUSE_MARKER_READ) || (state_d == FUSE_RECORD_READ));
  assign pgm_enter = (state_d != state_q) &&
      ((state_d == FUSE_MARKER_PGM) || (state_d == FUSE_RECORD_PGM));

  // The port takes a request in the first cycle of its state, with the address and word
  // decoded from state_q, to keep the next-state logic off the 32-bit program word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_enter_q <= 1'b0;
      pgm_enter_q  <= 1'b0;
    end else begin
      read_enter_q <= read_enter;
      pgm_enter_q  <= pgm_enter;
    end
  end

  assign port_addr = ((state_q == FUSE_MARKER_READ) || (state_q == FUSE_MARKER_PGM)) ? '0 :
      record_q + 1'b1;
  assign pgm_word = (state_q == FUSE_MARKER_PGM) ? FUSE_MARKER : wanted_q;

  gmb_fuse_port u_port (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_port_read(read_enter_q),
      .ctrl_port_program(pgm_enter_q),
      .ctrl_port_addr(port_addr),
      .ctrl_port_word(pgm_word),
      .port_ctrl_read_done(port_read_done),
      .port_ctrl_rdata(port_rdata),
      .port_ctrl_program_idle(pgm_idle),
      .fuse_rd_req(fuse_rd_req),
      .fuse_rd_addr(fuse_rd_addr),
      .fuse_rd_ack(fuse_rd_ack),
      .fuse_rd_data(fuse_rd_data),
      .fuse_pgm_req(fuse_pgm_req),
      .fuse_pgm_addr(fuse_pgm_addr),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_pgm_ack(fuse_pgm_ack)
  );

  // status and counts, each cleared by the operation that reports it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q <= 1'b0;
      parity_err_q <= 1'b0;
      parity_errors_q <= '0;
    end else if (start_load || (start_cmd && (cmd_q == FUSE_CMD_LOAD))) begin
      marker_q <= 1'b0;
      parity_err_q <= 1'b0;
      parity_errors_q <= '0;
    end else if ((state_q == FUSE_MARKER_CHECK) && (op_q == FUSE_CMD_LOAD)) begin
      marker_q <= marker_found;
    end else if ((state_q == FUSE_RECORD_CHECK) && (op_q == FUSE_CMD_LOAD) && !record_ok) begin
      parity_err_q <= 1'b1;
      parity_errors_q <= count_up(parity_errors_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conflict_q   <= 1'b0;
      conflicts_q  <= '0;
      programmed_q <= '0;
    end else if (start_cmd && (cmd_q == FUSE_CMD_PROGRAM)) begin
      conflict_q   <= 1'b0;
      conflicts_q  <= '0;
      programmed_q <= '0;
    end else if (op_q == FUSE_CMD_PROGRAM) begin
      if ((state_q == FUSE_MARKER_CHECK) && !marker_blank && !marker_found) begin
        conflict_q  <= 1'b1;
        conflicts_q <= count_up(conflicts_q);
      end
      if ((state_q == FUSE_RECORD_CHECK) && !record_match) begin
        if (record_blank) begin
          programmed_q <= count_up(programmed_q);
        end else begin
          conflict_q  <= 1'b1;
          conflicts_q <= count_up(conflicts_q);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verify_err_q <= 1'b0;
      mismatches_q <= '0;
    end else if (start_cmd && (cmd_q == FUSE_CMD_VERIFY)) begin
      verify_err_q <= 1'b0;
      mismatches_q <= '0;
    end else if (op_q == FUSE_CMD_VERIFY) begin
      if (((state_q == FUSE_MARKER_CHECK) && !marker_found) ||
          ((state_q == FUSE_RECORD_CHECK) && !record_match)) begin
        verify_err_q <= 1'b1;
        mismatches_q <= count_up(mismatches_q);
      end
    end
  end

  always_comb begin
    fuse_access_status = '0;
    fuse_access_status.busy = (state_q != FUSE_IDLE) || (cmd_q != FUSE_CMD_NONE) || need_load_q;
    fuse_access_status.loaded = loaded_q;
    fuse_access_status.marker = marker_q;
    fuse_access_status.parity_err = parity_err_q;
    fuse_access_status.conflict = conflict_q;
    fuse_access_status.verify_err = verify_err_q;
    fuse_access_status.programmed = programmed_q;
    fuse_access_status.conflicts = conflicts_q;
    fuse_access_status.mismatches = mismatches_q;
    fuse_access_status.parity_errors = parity_errors_q;
  end

  // Link strobes, one register of each per controller, so that the step decode drives a
  // few flops and not one per segment.
  logic [NUM_CTRLS-1:0] ctrl_shift;
  logic [NUM_CTRLS-1:0] ctrl_capture;
  logic [NUM_CTRLS-1:0] ctrl_update;
  logic [NUM_CTRLS-1:0] ctrl_update_all;

  for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_strobe
    if (CTRL_SEG[ctrl]) begin : g_segments
      logic shift_q;
      logic capture_q;
      logic update_q;
      logic update_all_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shift_q <= 1'b0;
          capture_q <= 1'b0;
          update_q <= 1'b0;
          update_all_q <= 1'b0;
        end else begin
          shift_q <= shift_fire;
          capture_q <= capture_fire;
          update_q <= update_fire && !load_all_q && (op_q == FUSE_CMD_LOAD);
          update_all_q <= update_fire && (load_all_q || ((op_q == FUSE_CMD_SOFT) && soft_ok[ctrl]));
        end
      end

      assign ctrl_shift[ctrl] = shift_q;
      assign ctrl_capture[ctrl] = capture_q;
      assign ctrl_update[ctrl] = update_q;
      assign ctrl_update_all[ctrl] = update_all_q;
    end else begin : g_no_segments
      assign ctrl_shift[ctrl] = 1'b0;
      assign ctrl_capture[ctrl] = 1'b0;
      assign ctrl_update[ctrl] = 1'b0;
      assign ctrl_update_all[ctrl] = 1'b0;
    end
  end

  // The first segment takes the image, every other one the serial output of the segment
  // before it as the up link returns it.
  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_link
    if (has_spares(macro)) begin : g_segment
      localparam int unsigned PREV_SEG = previous_segment(macro);
      localparam int unsigned CTRL = int'(MACRO_CFG[macro].ctrl);

      logic si_q;

      if (macro == FIRST_SEG) begin : g_first
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            si_q <= 1'b0;
          end else if (shift_fire) begin
            si_q <= image_bit;
          end
        end
      end else begin : g_next
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            si_q <= 1'b0;
          end else begin
            si_q <= wrap_fuse_link[PREV_SEG].repair_so;
          end
        end
      end

      assign fuse_wrap_shift[macro] = ctrl_shift[CTRL];
      assign fuse_wrap_capture[macro] = ctrl_capture[CTRL];
      assign fuse_wrap_update[macro] = ctrl_update[CTRL];
      assign fuse_wrap_update_all[macro] = ctrl_update_all[CTRL];
      assign fuse_wrap_si[macro] = si_q;
    end else begin : g_no_segment
      assign fuse_wrap_shift[macro] = 1'b0;
      assign fuse_wrap_capture[macro] = 1'b0;
      assign fuse_wrap_update[macro] = 1'b0;
      assign fuse_wrap_update_all[macro] = 1'b0;
      assign fuse_wrap_si[macro] = 1'b0;
    end
  end

endmodule
