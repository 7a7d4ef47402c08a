`ifndef TB_TABLE_PKG
`define TB_TABLE_PKG gmb_table_small_pkg
`endif

module tb_repair;

  import gmb_pkg::*;

  parameter int unsigned LINK_STAGES = 1;
  // longest acknowledge delay of the eFuse model in cycles
  parameter int unsigned ACK_MAX = 4;

  localparam int unsigned NUM_MACROS = `TB_TABLE_PKG::NUM_MACROS;
  localparam int unsigned NUM_CTRLS = `TB_TABLE_PKG::NUM_CTRLS;
  localparam gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = `TB_TABLE_PKG::MACRO_CFG;
  localparam int unsigned WAIT_LIMIT = 400000;

  typedef logic [FUSE_DATA_W-1:0] word_t;
  typedef word_t image_t[FUSE_WORDS];
  typedef gmb_repair_t repair_set_t[NUM_MACROS];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_CTRLS-1:0] func_rst_n = '0;
  logic hub_rst_n;
  logic [NUM_CTRLS-1:0] hub_func_rst_n;
  logic [NUM_CTRLS-1:0] hub_win_rst_n;

  gmb_fuse_cmd_e fuse_cmd = FUSE_CMD_NONE;
  gmb_fuse_status_t status;
  logic fuse_rd_req;
  logic [FUSE_ADDR_W-1:0] fuse_rd_addr;
  logic fuse_rd_ack = 1'b0;
  logic [FUSE_DATA_W-1:0] fuse_rd_data = '0;
  logic fuse_pgm_req;
  logic [FUSE_ADDR_W-1:0] fuse_pgm_addr;
  logic [FUSE_BIT_W-1:0] fuse_pgm_bit;
  logic fuse_pgm_ack = 1'b0;

  logic [NUM_MACROS-1:0] link_shift;
  logic [NUM_MACROS-1:0] link_capture;
  logic [NUM_MACROS-1:0] link_update;
  logic [NUM_MACROS-1:0] link_update_all;
  logic [NUM_MACROS-1:0] link_si;
  gmb_link_up_t [NUM_MACROS-1:0] hub_up;

  gmb_bira_t bira_result[NUM_MACROS];
  gmb_repair_t repair[NUM_MACROS];
  gmb_repair_t in_use[NUM_MACROS];
  logic [NUM_MACROS-1:0] loaded;
  // an online window's hold of each macro's repair outputs
  logic [NUM_MACROS-1:0] hold = '0;

  // eFuse contents, bits that refuse to program, and the reads of each word
  word_t efuse[FUSE_WORDS];
  word_t stuck[FUSE_WORDS];
  int unsigned reads[FUSE_WORDS];
  int unsigned programs;

  // expected outputs, and the macros whose outputs must not move
  repair_set_t expect_repair;
  logic [NUM_MACROS-1:0] frozen = '0;
  gmb_repair_t frozen_repair[NUM_MACROS];

  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #1 clk = ~clk;

  // resets as the hub synchronizes them
  gmb_reset_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_rst_n(hub_rst_n)
  );

  for (genvar ctrl = 0; ctrl < NUM_CTRLS; ctrl++) begin : g_func_rst
    gmb_reset_sync u_func_rst_sync (
        .clk(clk),
        .rst_n(func_rst_n[ctrl]),
        .sync_rst_n(hub_func_rst_n[ctrl])
    );

    gmb_reset_sync u_win_rst_sync (
        .clk(clk),
        .rst_n(rst_n | func_rst_n[ctrl]),
        .sync_rst_n(hub_win_rst_n[ctrl])
    );
  end

  gmb_fuse_ctrl #(
      .NUM_MACROS (NUM_MACROS),
      .NUM_CTRLS  (NUM_CTRLS),
      .MACRO_CFG  (MACRO_CFG),
      .LINK_STAGES(LINK_STAGES)
  ) u_fuse_ctrl (
      .clk(clk),
      .rst_n(hub_rst_n),
      .func_rst_n(hub_func_rst_n),
      .access_fuse_cmd(fuse_cmd),
      .fuse_access_status(status),
      .fuse_rd_req(fuse_rd_req),
      .fuse_rd_addr(fuse_rd_addr),
      .fuse_rd_ack(fuse_rd_ack),
      .fuse_rd_data(fuse_rd_data),
      .fuse_pgm_req(fuse_pgm_req),
      .fuse_pgm_addr(fuse_pgm_addr),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_pgm_ack(fuse_pgm_ack),
      .fuse_wrap_shift(link_shift),
      .fuse_wrap_capture(link_capture),
      .fuse_wrap_update(link_update),
      .fuse_wrap_update_all(link_update_all),
      .fuse_wrap_si(link_si),
      .wrap_fuse_link(hub_up)
  );

  // links and segments
  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    localparam int unsigned CTRL = int'(MACRO_CFG[macro].ctrl);
    localparam bit HAS_SPARES = (MACRO_CFG[macro].spare_rows != '0) ||
        (MACRO_CFG[macro].spare_cols != '0);

    gmb_link_down_t hub_down;
    gmb_link_down_t wrap_down;
    gmb_link_up_t   wrap_up;

    always_comb begin
      hub_down = '0;
      hub_down.repair_shift = link_shift[macro];
      hub_down.repair_capture = link_capture[macro];
      hub_down.repair_update = link_update[macro];
      hub_down.repair_update_all = link_update_all[macro];
      hub_down.repair_si = link_si[macro];
    end

    gmb_pipe #(
        .WIDTH ($bits(gmb_link_down_t)),
        .STAGES(LINK_STAGES)
    ) u_down_pipe (
        .clk(clk),
        .rst_n(hub_rst_n),
        .pipe_in(hub_down),
        .pipe_out(wrap_down)
    );

    gmb_pipe #(
        .WIDTH ($bits(gmb_link_up_t)),
        .STAGES(LINK_STAGES)
    ) u_up_pipe (
        .clk(clk),
        .rst_n(hub_rst_n),
        .pipe_in(wrap_up),
        .pipe_out(hub_up[macro])
    );

    if (HAS_SPARES) begin : g_seg
      logic seg_so;
      logic seg_loaded;
      gmb_repair_t seg_in_use;
      gmb_repair_t seg_repair;

      gmb_repair_seg #(
          .CFG(MACRO_CFG[macro])
      ) u_repair_seg (
          .clk(clk),
          .rst_n(hub_rst_n),
          .func_rst_n(hub_func_rst_n[CTRL]),
          .win_rst_n(hub_win_rst_n[CTRL]),
          .wrap_seg_hold(hold[macro]),
          .wrap_seg_shift(wrap_down.repair_shift),
          .wrap_seg_si(wrap_down.repair_si),
          .wrap_seg_capture(wrap_down.repair_capture),
          .wrap_seg_update(wrap_down.repair_update),
          .wrap_seg_update_all(wrap_down.repair_update_all),
          .bira_seg_result(bira_result[macro]),
          .seg_wrap_so(seg_so),
          .seg_wrap_loaded(seg_loaded),
          .seg_bira_in_use(seg_in_use),
          .seg_mem_repair(seg_repair)
      );

      always_comb begin
        wrap_up = '0;
        wrap_up.repair_loaded = seg_loaded;
        wrap_up.repair_so = seg_so;
      end

      assign repair[macro] = seg_repair;
      assign in_use[macro] = seg_in_use;
      assign loaded[macro] = seg_loaded;
    end else begin : g_no_seg
      always_comb begin
        wrap_up = '0;
        wrap_up.repair_loaded = 1'b1;
      end

      assign repair[macro] = '0;
      assign in_use[macro] = '0;
      assign loaded[macro] = 1'b1;
    end
  end

  // eFuse model: every acknowledge comes 1 to ACK_MAX cycles after its request rises
  int rd_left = -1;
  int pgm_left = -1;

  always @(posedge clk) begin
    fuse_rd_ack <= 1'b0;
    if (!fuse_rd_req || fuse_rd_ack) begin
      rd_left = -1;
    end else begin
      if (rd_left < 0) begin
        rd_left = $urandom_range(ACK_MAX - 1, 0);
      end
      if (rd_left == 0) begin
        fuse_rd_ack  <= 1'b1;
        fuse_rd_data <= efuse[fuse_rd_addr];
        reads[fuse_rd_addr]++;
        rd_left = -1;
      end else begin
        rd_left--;
      end
    end
  end

  always @(posedge clk) begin
    fuse_pgm_ack <= 1'b0;
    if (!fuse_pgm_req || fuse_pgm_ack) begin
      pgm_left = -1;
    end else begin
      if (pgm_left < 0) begin
        pgm_left = $urandom_range(ACK_MAX - 1, 0);
      end
      if (pgm_left == 0) begin
        fuse_pgm_ack <= 1'b1;
        efuse[fuse_pgm_addr][fuse_pgm_bit] = efuse[fuse_pgm_addr][fuse_pgm_bit] |
            !stuck[fuse_pgm_addr][fuse_pgm_bit];
        programs++;
        pgm_left = -1;
      end else begin
        pgm_left--;
      end
    end
  end

  // frozen outputs
  always @(posedge clk) begin
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      if (frozen[macro] && (repair[macro] !== frozen_repair[macro])) begin
        $display("ERROR %0t: repair of macro %0d moved from %h to %h", $time, macro,
                 frozen_repair[macro], repair[macro]);
        errors++;
        frozen_repair[macro] = repair[macro];
      end
    end
  end

  // table helpers
  function automatic bit has_spares(int macro);
    return (MACRO_CFG[macro].spare_rows != '0) || (MACRO_CFG[macro].spare_cols != '0);
  endfunction

  function automatic int first_record(int macro);
    int record = 0;
    for (int other = 0; other < macro; other++) begin
      record += int'(MACRO_CFG[other].spare_rows) + int'(MACRO_CFG[other].spare_cols);
    end
    return record;
  endfunction

  function automatic int record_total();
    return first_record(NUM_MACROS);
  endfunction

  function automatic int rows_of(int macro);
    return int'(MACRO_CFG[macro].depth) >> MACRO_CFG[macro].col_mux_log2;
  endfunction

  function automatic word_t make_record(bit enable, int addr);
    word_t word = '0;
    if (enable) begin
      word[0] = 1'b1;
      word[14:1] = 14'(addr);
      word[31] = ^word[30:0];
    end
    return word;
  endfunction

  function automatic bit record_valid(word_t word);
    return !(^word) && (word[30:15] == '0);
  endfunction

  // repairs that a load of the image gives
  function automatic repair_set_t decode(image_t image);
    repair_set_t result;
    bit marker = (image[0] == FUSE_MARKER);
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      int record = first_record(macro);
      result[macro] = '0;
      for (int row = 0; row < int'(MACRO_CFG[macro].spare_rows); row++) begin
        word_t word = image[1+record];
        if (marker && record_valid(word) && word[0]) begin
          result[macro].row_en[row]   = 1'b1;
          result[macro].row_addr[row] = word[14:1];
        end
        record++;
      end
      for (int col = 0; col < int'(MACRO_CFG[macro].spare_cols); col++) begin
        word_t word = image[1+record];
        if (marker && record_valid(word) && word[0]) begin
          result[macro].col_en[col]   = 1'b1;
          result[macro].col_addr[col] = word[8:1];
        end
        record++;
      end
    end
    return result;
  endfunction

  function automatic int bad_records(image_t image);
    int count = 0;
    if (image[0] != FUSE_MARKER) begin
      return 0;
    end
    for (int record = 0; record < record_total(); record++) begin
      count += record_valid(image[1+record]) ? 0 : 1;
    end
    return count;
  endfunction

  function automatic gmb_repair_t only_present(int macro, gmb_repair_t value);
    gmb_repair_t result = '0;
    for (int slot = 0; slot < int'(MACRO_CFG[macro].spare_rows); slot++) begin
      result.row_en[slot]   = value.row_en[slot];
      result.row_addr[slot] = value.row_en[slot] ? value.row_addr[slot] : '0;
    end
    for (int slot = 0; slot < int'(MACRO_CFG[macro].spare_cols); slot++) begin
      result.col_en[slot]   = value.col_en[slot];
      result.col_addr[slot] = value.col_en[slot] ? value.col_addr[slot] : '0;
    end
    return result;
  endfunction

  // what a soft repair leaves, and the image that matches it
  function automatic repair_set_t soft_result(repair_set_t current);
    repair_set_t result = current;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      if (has_spares(macro) && bira_result[macro].done && bira_result[macro].repairable) begin
        result[macro] = only_present(macro, bira_result[macro].alloc);
      end
    end
    return result;
  endfunction

  function automatic image_t wanted_image(repair_set_t wanted);
    image_t image;
    for (int word = 0; word < FUSE_WORDS; word++) begin
      image[word] = '0;
    end
    image[0] = FUSE_MARKER;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      int record = first_record(macro);
      for (int row = 0; row < int'(MACRO_CFG[macro].spare_rows); row++) begin
        image[1+record] = make_record(wanted[macro].row_en[row], int'(wanted[macro].row_addr[row]));
        record++;
      end
      for (int col = 0; col < int'(MACRO_CFG[macro].spare_cols); col++) begin
        image[1+record] = make_record(wanted[macro].col_en[col], int'(wanted[macro].col_addr[col]));
        record++;
      end
    end
    return image;
  endfunction

  // stimulus helpers
  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle(string what);
    int waited = 0;
    // the controller may start a load a few cycles after a reset ends
    cycles(4 * LINK_STAGES + 12);
    while (status.busy) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        $display("ERROR %0t: %s: still busy after %0d cycles", $time, what, waited);
        errors++;
        $finish;
      end
    end
  endtask

  task automatic command(gmb_fuse_cmd_e cmd);
    wait_idle("before a command");
    @(negedge clk);
    fuse_cmd = cmd;
    @(negedge clk);
    fuse_cmd = FUSE_CMD_NONE;
    wait_idle($sformatf("command %s", cmd.name()));
  endtask

  task automatic clear_reads();
    for (int word = 0; word < FUSE_WORDS; word++) begin
      reads[word] = 0;
    end
  endtask

  task automatic check(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) begin
      $display("ERROR %0t: %s is %0h, expected %0h", $time, what, seen, expected);
      errors++;
    end
  endtask

  task automatic check_repairs(string what);
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      check($sformatf("%s: repair of macro %0d", what, macro), 64'(repair[macro]),
            64'(expect_repair[macro]));
      check($sformatf("%s: loaded flag of macro %0d", what, macro), 64'(loaded[macro]), 64'(1));
    end
    check($sformatf("%s: LOADED", what), 64'(status.loaded), 64'(1));
  endtask

  // a load reads the marker, then every record once when the marker is there
  task automatic check_load_reads(string what, image_t image);
    for (int word = 0; word < FUSE_WORDS; word++) begin
      int expected = 0;
      if (word == 0) begin
        expected = 1;
      end else if ((word <= record_total()) && (image[0] == FUSE_MARKER)) begin
        expected = 1;
      end
      check($sformatf("%s: reads of word %0d", what, word), 64'(reads[word]), 64'(expected));
    end
  endtask

  task automatic check_image(string what, image_t expected);
    for (int word = 0; word < FUSE_WORDS; word++) begin
      check($sformatf("%s: eFuse word %0d", what, word), 64'(efuse[word]), 64'(expected[word]));
    end
  endtask

  task automatic freeze(logic [NUM_MACROS-1:0] macros);
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      frozen_repair[macro] = repair[macro];
    end
    frozen = macros;
  endtask

  task automatic power_up();
    frozen = '0;
    @(negedge clk);
    rst_n = 1'b0;
    func_rst_n = '0;
    cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    func_rst_n = '1;
    wait_idle("power-up load");
  endtask

  task automatic pulse_func(int ctrl, int length);
    @(negedge clk);
    func_rst_n[ctrl] = 1'b0;
    cycles(length);
    @(negedge clk);
    func_rst_n[ctrl] = 1'b1;
  endtask

  task automatic finish_test(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s", name);
      failed++;
    end
  endtask

  // random repairs and images
  function automatic gmb_repair_t random_repair(int macro, int percent);
    gmb_repair_t value = '0;
    for (int slot = 0; slot < int'(MACRO_CFG[macro].spare_rows); slot++) begin
      if ($urandom_range(99) < percent) begin
        value.row_en[slot]   = 1'b1;
        value.row_addr[slot] = ROW_W'($urandom_range(rows_of(macro) - 1));
      end
    end
    for (int slot = 0; slot < int'(MACRO_CFG[macro].spare_cols); slot++) begin
      if ($urandom_range(99) < percent) begin
        value.col_en[slot]   = 1'b1;
        value.col_addr[slot] = BIT_IDX_W'($urandom_range(int'(MACRO_CFG[macro].width) - 1));
      end
    end
    return value;
  endfunction

  // new spares in slots that are free now
  function automatic gmb_repair_t add_spares(int macro, gmb_repair_t current, int percent);
    gmb_repair_t extra = random_repair(macro, percent);
    gmb_repair_t value = current;
    for (int slot = 0; slot < SPARE_MAX; slot++) begin
      if (!current.row_en[slot] && extra.row_en[slot]) begin
        value.row_en[slot]   = 1'b1;
        value.row_addr[slot] = extra.row_addr[slot];
      end
      if (!current.col_en[slot] && extra.col_en[slot]) begin
        value.col_en[slot]   = 1'b1;
        value.col_addr[slot] = extra.col_addr[slot];
      end
    end
    return value;
  endfunction

  // The spares in use at the run's START, which a load since then can have changed, so they
  // are taken at random here.
  task automatic not_analysed_bira(int macro);
    bira_result[macro] = '0;
    bira_result[macro].done = 1'b1;
    bira_result[macro].not_analysed = 1'b1;
    bira_result[macro].alloc = random_repair(macro, 100);
  endtask

  task automatic clear_bira();
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      bira_result[macro] = '0;
    end
  endtask

  // done and repairable with new spares on about half the macros, done and unrepairable
  // on some of the others, and not analysed on not_analysed_percent of them
  task automatic random_bira(int percent, int not_analysed_percent = 0);
    bit any_not_analysed = 1'b0;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      int pick = $urandom_range(3);
      bira_result[macro] = '0;
      if ((not_analysed_percent != 0) && ($urandom_range(99) < not_analysed_percent)) begin
        not_analysed_bira(macro);
        any_not_analysed = any_not_analysed || has_spares(macro);
      end else if (pick < 2) begin
        bira_result[macro].done = 1'b1;
        bira_result[macro].repairable = 1'b1;
        bira_result[macro].alloc = add_spares(macro, expect_repair[macro], percent);
      end else if (pick == 2) begin
        bira_result[macro].done  = 1'b1;
        bira_result[macro].alloc = random_repair(macro, 100);
      end
    end
    if ((not_analysed_percent != 0) && !any_not_analysed) begin
      int macro;
      do begin
        macro = $urandom_range(NUM_MACROS - 1);
      end while (!has_spares(
          macro
      ));
      not_analysed_bira(macro);
    end
  endtask

  function automatic int used_spares(repair_set_t set);
    int count = 0;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      count += $countones(set[macro].row_en) + $countones(set[macro].col_en);
    end
    return count;
  endfunction

  task automatic random_image(int bad_percent);
    repair_set_t value;
    image_t image;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      value[macro] = random_repair(macro, 60);
    end
    image = wanted_image(value);
    for (int record = 0; record < record_total(); record++) begin
      if ($urandom_range(99) < bad_percent) begin
        image[1+record][$urandom_range(30, 15)] = 1'b1;
      end else if ($urandom_range(99) < bad_percent) begin
        image[1+record][31] = !image[1+record][31];
      end
    end
    for (int word = 0; word < FUSE_WORDS; word++) begin
      efuse[word] = image[word];
    end
  endtask

  function automatic image_t efuse_image();
    image_t image;
    for (int word = 0; word < FUSE_WORDS; word++) begin
      image[word] = efuse[word];
    end
    return image;
  endfunction

  function automatic int pick_ctrl();
    int ctrl;
    do begin
      ctrl = $urandom_range(NUM_MACROS - 1);
    end while (!has_spares(
        ctrl
    ));
    return int'(MACRO_CFG[ctrl].ctrl);
  endfunction

  function automatic logic [NUM_MACROS-1:0] macros_of(int ctrl);
    logic [NUM_MACROS-1:0] mask = '0;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      mask[macro] = (int'(MACRO_CFG[macro].ctrl) == ctrl);
    end
    return mask;
  endfunction

  // the fused repairs become the expected ones of the given macros
  function automatic void expect_fused(logic [NUM_MACROS-1:0] macros, repair_set_t fused);
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      if (macros[macro]) begin
        expect_repair[macro] = fused[macro];
      end
    end
  endfunction

  // tests
  task automatic test_blank_power_up();
    int unsigned errors_at_start = errors;
    for (int word = 0; word < FUSE_WORDS; word++) begin
      efuse[word] = '0;
      stuck[word] = '0;
    end
    clear_reads();
    power_up();
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      expect_repair[macro] = '0;
    end
    check_repairs("blank power-up");
    check_load_reads("blank power-up", efuse_image());
    check("blank power-up: MARKER", 64'(status.marker), 64'(0));
    finish_test("blank_power_up", errors_at_start);
  endtask

  task automatic test_load_image();
    int unsigned errors_at_start = errors;
    random_image(15);
    clear_reads();
    command(FUSE_CMD_LOAD);
    expect_repair = decode(efuse_image());
    check_repairs("load");
    check_load_reads("load", efuse_image());
    check("load: MARKER", 64'(status.marker), 64'(1));
    check("load: PARITY_ERRORS", 64'(status.parity_errors), 64'(bad_records(efuse_image())));
    check("load: PARITY_ERR", 64'(status.parity_err), 64'(bad_records(efuse_image()) != 0));
    // the same image after a power-up
    clear_reads();
    power_up();
    check_repairs("power-up load");
    check_load_reads("power-up load", efuse_image());
    finish_test("load_image", errors_at_start);
  endtask

  task automatic test_rst_alone();
    int unsigned errors_at_start = errors;
    int unsigned programs_before = programs;
    clear_reads();
    freeze('1);
    @(negedge clk);
    rst_n = 1'b0;
    cycles($urandom_range(8, 2));
    @(negedge clk);
    rst_n = 1'b1;
    wait_idle("rst_n alone");
    cycles(50);
    for (int word = 0; word < FUSE_WORDS; word++) begin
      check($sformatf("rst_n alone: reads of word %0d", word), 64'(reads[word]), 64'(0));
    end
    check("rst_n alone: programs", 64'(programs), 64'(programs_before));
    check_repairs("rst_n alone");
    frozen = '0;
    finish_test("rst_alone", errors_at_start);
  endtask

  task automatic test_soft_repair(string name = "soft_repair", int not_analysed_percent = 0);
    int unsigned errors_at_start = errors;
    random_bira(70, not_analysed_percent);
    freeze('1);
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      if (bira_result[macro].done && bira_result[macro].repairable) begin
        frozen[macro] = 1'b0;
      end
    end
    expect_repair = soft_result(expect_repair);
    command(FUSE_CMD_SOFT);
    check_repairs(name);
    frozen = '0;
    finish_test(name, errors_at_start);
  endtask

  // func_rst_n of one controller brings its repairs back from the fuses
  task automatic test_func_reload();
    int unsigned errors_at_start = errors;
    int ctrl = pick_ctrl();
    logic [NUM_MACROS-1:0] own = macros_of(ctrl);
    repair_set_t fused = decode(efuse_image());
    freeze(~own);
    pulse_func(ctrl, $urandom_range(6, 1));
    wait_idle("func_rst_n reload");
    expect_fused(own, fused);
    check_repairs($sformatf("func_rst_n[%0d] reload", ctrl));
    frozen = '0;
    finish_test("func_reload", errors_at_start);
  endtask

  // func_rst_n held low through a whole load command
  task automatic test_func_held();
    int unsigned errors_at_start = errors;
    int ctrl = pick_ctrl();
    logic [NUM_MACROS-1:0] own = macros_of(ctrl);
    repair_set_t fused = decode(efuse_image());
    @(negedge clk);
    func_rst_n[ctrl] = 1'b0;
    cycles(4);
    expect_fused(~own, fused);
    command(FUSE_CMD_LOAD);
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      if (!own[macro]) begin
        check($sformatf("held: repair of macro %0d", macro), 64'(repair[macro]),
              64'(expect_repair[macro]));
      end else if (has_spares(macro)) begin
        check($sformatf("held: loaded flag of macro %0d", macro), 64'(loaded[macro]), 64'(0));
        check($sformatf("held: repair of macro %0d", macro), 64'(repair[macro]), 64'(0));
      end
    end
    check("held: LOADED", 64'(status.loaded), 64'(0));
    freeze(~own);
    cycles($urandom_range(200, 20));
    @(negedge clk);
    func_rst_n[ctrl] = 1'b1;
    wait_idle("release after a held func_rst_n");
    expect_fused(own, fused);
    check_repairs($sformatf("func_rst_n[%0d] held", ctrl));
    frozen = '0;
    finish_test("func_held", errors_at_start);
  endtask

  // func_rst_n pulses while a load shifts
  task automatic test_func_mid_shift();
    int unsigned errors_at_start = errors;
    int ctrl = pick_ctrl();
    int other = pick_ctrl();
    logic [NUM_MACROS-1:0] own = macros_of(ctrl) | macros_of(other);
    repair_set_t fused = decode(efuse_image());
    freeze(~own);
    pulse_func(other, 2);
    // into the shifts of that reload
    cycles($urandom_range(40 + 8 * LINK_STAGES, 12));
    pulse_func(ctrl, $urandom_range(5, 1));
    wait_idle("func_rst_n in the middle of a shift");
    expect_fused(own, fused);
    check_repairs($sformatf("func_rst_n[%0d] during the reload of %0d", ctrl, other));
    frozen = '0;
    finish_test("func_mid_shift", errors_at_start);
  endtask

  // program the wanted image, check it, and load it back
  task automatic test_program(string name, int percent, int not_analysed_percent = 0);
    int unsigned errors_at_start = errors;
    image_t old_image = efuse_image();
    image_t wanted;
    image_t expected;
    int programmed = 0;
    int conflicts = 0;
    int mismatches = 0;
    repair_set_t after;
    random_bira(percent, not_analysed_percent);
    after = soft_result(expect_repair);
    wanted = wanted_image(after);
    expected = old_image;
    if (old_image[0] == '0) begin
      expected[0] = FUSE_MARKER;
    end
    for (int record = 0; record < record_total(); record++) begin
      word_t now = old_image[1+record];
      if (now == wanted[1+record]) begin
        continue;
      end
      if (now == '0) begin
        expected[1+record] = wanted[1+record] & ~stuck[1+record];
        programmed++;
      end else begin
        conflicts++;
      end
    end
    for (int word = 0; word <= record_total(); word++) begin
      mismatches += (expected[word] != wanted[word]) ? 1 : 0;
    end
    if ((old_image[0] != '0) && (old_image[0] != FUSE_MARKER)) begin
      expected   = old_image;
      programmed = 0;
      conflicts  = 1;
    end
    freeze('1);
    command(FUSE_CMD_PROGRAM);
    check_image($sformatf("%s: program", name), expected);
    check($sformatf("%s: PROGRAMMED", name), 64'(status.programmed), 64'(programmed));
    check($sformatf("%s: CONFLICTS", name), 64'(status.conflicts), 64'(conflicts));
    check($sformatf("%s: CONFLICT", name), 64'(status.conflict), 64'(conflicts != 0));
    if ((old_image[0] == '0) || (old_image[0] == FUSE_MARKER)) begin
      command(FUSE_CMD_VERIFY);
      check($sformatf("%s: MISMATCHES", name), 64'(status.mismatches), 64'(mismatches));
      check($sformatf("%s: VERIFY_ERR", name), 64'(status.verify_err), 64'(mismatches != 0));
    end
    frozen = '0;
    // soft repair, then a power-up that loads the fuses
    command(FUSE_CMD_SOFT);
    expect_repair = after;
    check_repairs($sformatf("%s: soft repair", name));
    clear_bira();
    clear_reads();
    power_up();
    expect_repair = decode(efuse_image());
    check_repairs($sformatf("%s: power-up", name));
    check_load_reads($sformatf("%s: power-up", name), efuse_image());
    finish_test(name, errors_at_start);
  endtask

  // a load without the marker after a verify has shifted records through the chain
  task automatic test_no_marker();
    int unsigned errors_at_start = errors;
    random_image(0);
    clear_bira();
    command(FUSE_CMD_LOAD);
    command(FUSE_CMD_VERIFY);
    efuse[0] = '0;
    clear_reads();
    command(FUSE_CMD_LOAD);
    expect_repair = decode(efuse_image());
    check_repairs("no marker");
    check_load_reads("no marker", efuse_image());
    check("no marker: MARKER", 64'(status.marker), 64'(0));
    check("no marker: PARITY_ERRORS", 64'(status.parity_errors), 64'(0));
    efuse[0] = FUSE_MARKER;
    command(FUSE_CMD_LOAD);
    expect_repair = decode(efuse_image());
    check_repairs("marker back");
    finish_test("no_marker", errors_at_start);
  endtask

  // a soft repair that meets the end of a func_rst_n pulse, sent wherever the controller
  // is idle as the registers would
  task automatic test_soft_race();
    int unsigned errors_at_start = errors;
    for (int offset = -3; offset < 8; offset++) begin
      int ctrl = pick_ctrl();
      logic [NUM_MACROS-1:0] own = macros_of(ctrl);
      repair_set_t fused = decode(efuse_image());
      repair_set_t soft_repairs;
      bit sent = 1'b0;
      random_bira(60);
      for (int macro = 0; macro < NUM_MACROS; macro++) begin
        if (own[macro]) begin
          bira_result[macro] = '0;
        end
      end
      soft_repairs = soft_result(expect_repair);
      @(negedge clk);
      func_rst_n[ctrl] = 1'b0;
      cycles($urandom_range(2));
      if (offset < 0) begin
        cycles(-offset);
      end
      @(negedge clk);
      if (offset < 0 && !status.busy) begin
        fuse_cmd = FUSE_CMD_SOFT;
        sent = 1'b1;
      end
      func_rst_n[ctrl] = 1'b1;
      if (offset >= 0) begin
        cycles(offset);
        @(negedge clk);
        if (!status.busy) begin
          fuse_cmd = FUSE_CMD_SOFT;
          sent = 1'b1;
        end
      end
      @(negedge clk);
      fuse_cmd = FUSE_CMD_NONE;
      wait_idle("soft repair at a func_rst_n");
      for (int macro = 0; macro < NUM_MACROS; macro++) begin
        expect_repair[macro] = own[macro] ? fused[macro] : (sent ? soft_repairs[macro] : expect_repair[macro]);
      end
      check_repairs($sformatf("soft repair %0d cycles from the end of func_rst_n[%0d]", offset, ctrl
                    ));
      // back to the fused repairs
      clear_bira();
      command(FUSE_CMD_LOAD);
      expect_repair = fused;
    end
    finish_test("soft_race", errors_at_start);
  endtask

  task automatic check_in_use(string what, logic [NUM_MACROS-1:0] macros, repair_set_t expected);
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      if (macros[macro]) begin
        check($sformatf("%s: update stage of macro %0d", what, macro), 64'(in_use[macro]),
              64'(expected[macro]));
      end
    end
  endtask

  // An online window holds the repair outputs of one controller's macros through rst_n, a
  // func_rst_n and its reload, a load and a soft repair. The outputs show the update stage
  // from the first cycle without the hold.
  task automatic test_hold();
    int unsigned errors_at_start = errors;
    int ctrl = pick_ctrl();
    logic [NUM_MACROS-1:0] own = macros_of(ctrl);
    repair_set_t fused = decode(efuse_image());
    repair_set_t soft_repairs;
    logic [NUM_MACROS-1:0] held = '0;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      held[macro] = own[macro] && has_spares(macro);
    end

    // a soft repair first, so that the reload changes the update stage
    random_bira(60);
    expect_repair = soft_result(expect_repair);
    command(FUSE_CMD_SOFT);
    check_repairs("hold: soft repair before the window");

    @(negedge clk);
    hold = held;
    freeze(held);

    // rst_n alone
    @(negedge clk);
    rst_n = 1'b0;
    cycles($urandom_range(6, 2));
    @(negedge clk);
    rst_n = 1'b1;
    wait_idle("hold: rst_n alone");
    check_in_use("hold: rst_n alone", held, expect_repair);

    // func_rst_n, then the reload's updates
    pulse_func(ctrl, $urandom_range(6, 1));
    wait_idle("hold: func_rst_n reload");
    check_in_use("hold: func_rst_n reload", held, fused);
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      if (held[macro]) begin
        check($sformatf("hold: loaded flag of macro %0d", macro), 64'(loaded[macro]), 64'(1));
      end
    end

    // a load and a soft repair, both update_all
    command(FUSE_CMD_LOAD);
    check_in_use("hold: load", held, fused);
    expect_repair = fused;
    clear_bira();
    random_bira(60);
    soft_repairs = soft_result(fused);
    command(FUSE_CMD_SOFT);
    check_in_use("hold: soft repair", held, soft_repairs);
    check("hold: LOADED", 64'(status.loaded), 64'(1));

    // release
    @(negedge clk);
    hold   = '0;
    frozen = '0;
    @(posedge clk);
    expect_repair = soft_repairs;
    check_repairs("hold: first cycle after the release");
    clear_bira();
    command(FUSE_CMD_LOAD);
    expect_repair = fused;
    finish_test("hold", errors_at_start);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("table with %0d macros and %0d records, LINK_STAGES %0d, seed %0d", NUM_MACROS,
             record_total(), LINK_STAGES, seed);
    clear_bira();
    programs = 0;

    test_blank_power_up();
    test_program("wafer_sort", 40);
    test_program("second_insertion", 60);
    test_rst_alone();
    test_func_reload();
    test_func_held();
    test_func_mid_shift();
    test_load_image();
    test_soft_repair();
    test_func_reload();
    test_rst_alone();
    test_program("conflict", 80);
    begin
      // a record bit that does not program
      for (int record = 1; record <= record_total(); record++) begin
        if (efuse[record] == '0) begin
          stuck[record][0] = 1'b1;
          break;
        end
      end
      test_program("verify_error", 100);
      for (int word = 0; word < FUSE_WORDS; word++) begin
        stuck[word] = '0;
      end
    end
    test_no_marker();
    test_soft_race();
    test_hold();
    efuse[0] = 32'h0000_0100;
    test_program("marker_conflict", 50);

    // results not analysed among the others, from a blank eFuse block
    for (int word = 0; word < FUSE_WORDS; word++) begin
      efuse[word] = '0;
    end
    power_up();
    expect_repair = decode(efuse_image());
    test_program("not_analysed_program", 60, 40);
    test_soft_repair("not_analysed_soft_repair", 40);
    test_program("not_analysed_second_insertion", 60, 40);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

bind gmb_repair_seg gmb_repair_seg_chk #(
    .CFG(CFG)
) u_repair_seg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .func_rst_n(func_rst_n),
    .win_rst_n(win_rst_n),
    .wrap_seg_hold(wrap_seg_hold),
    .wrap_seg_shift(wrap_seg_shift),
    .wrap_seg_capture(wrap_seg_capture),
    .wrap_seg_update(wrap_seg_update),
    .wrap_seg_update_all(wrap_seg_update_all),
    .bira_seg_result(bira_seg_result),
    .wanted(wanted),
    .repair_q(repair_q),
    .seg_wrap_loaded(seg_wrap_loaded),
    .seg_mem_repair(seg_mem_repair)
);
