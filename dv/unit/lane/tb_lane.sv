module tb_lane;

  import gmb_pkg::*;
  import tb_lane_pkg::*;

  parameter int unsigned CONFIG = 0;
  parameter int unsigned LINK_STAGES = 3;
  parameter bit SAFETY = 1'b0;

  localparam gmb_macro_cfg_t CFG = tb_cfg(CONFIG);
  localparam int unsigned READ_LAT = int'(CFG.read_latency);
  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned DEPTH = int'(CFG.depth);
  localparam logic [DATA_W-1:0] WIDTH_MASK = DATA_W'({WIDTH{1'b1}});
  localparam logic [ADDR_W-1:0] ADDR_MASK = ADDR_W'({clog2_min1(DEPTH) {1'b1}});
  localparam int unsigned TIMEOUT = 200000;
  localparam bit TWO_PORT = cfg_two_port(CFG);
  localparam bit ECC = cfg_ecc(CFG);
  // read latency of the test path, the decode register of an ecc entry included
  localparam int unsigned TEST_LAT = cfg_test_latency(CFG);
  localparam tb_columns_t COLUMNS = tb_columns(CFG);

  typedef enum int unsigned {
    PHASE_IDLE,
    PHASE_CLEAR,
    PHASE_LOAD,
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_DONE
  } phase_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic win_rst_n = 1'b0;

  gmb_link_down_t hub_down_q;
  gmb_link_down_t hub_down;
  gmb_link_down_t wrap_down;
  gmb_link_up_t wrap_up;
  gmb_link_up_t hub_up;
  gmb_win_down_t hub_wrap_win = '0;
  gmb_win_up_t wrap_hub_win;
  logic win_req = 1'b0;
  logic win_gnt = 1'b0;

  logic func_ce;
  logic func_we;
  logic [ADDR_W-1:0] func_addr;
  logic [DATA_W-1:0] func_wdata;
  logic [DATA_W-1:0] func_mask;
  logic func_re;
  logic [ADDR_W-1:0] func_raddr;
  logic [DATA_W-1:0] func_rdata;
  logic func_ecc_corrected;
  logic func_ecc_uncorrectable;
  logic func_stall;
  logic mem_ce;
  logic mem_we;
  logic [ADDR_W-1:0] mem_addr;
  logic [DATA_W-1:0] mem_wdata;
  logic [DATA_W-1:0] mem_mask;
  logic mem_re;
  logic [ADDR_W-1:0] mem_raddr;
  logic [DATA_W-1:0] mem_rdata;
  gmb_repair_t mem_repair;

  always #1 clk = ~clk;

  // links
  gmb_pipe #(
      .WIDTH ($bits(gmb_link_down_t)),
      .STAGES(LINK_STAGES)
  ) u_down_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_in(hub_down),
      .pipe_out(wrap_down)
  );

  gmb_pipe #(
      .WIDTH ($bits(gmb_link_up_t)),
      .STAGES(LINK_STAGES)
  ) u_up_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_in(wrap_up),
      .pipe_out(hub_up)
  );

  gmb_mem_wrap #(
      .CFG(CFG),
      .MACRO_INDEX(5),
      .LINK_STAGES(LINK_STAGES),
      .SAFETY(SAFETY)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(rst_n),
      .win_rst_n(win_rst_n),
      .pipe_wrap_link(wrap_down),
      .wrap_hub_link(wrap_up),
      .hub_wrap_win(hub_wrap_win),
      .wrap_hub_win(wrap_hub_win),
      .func_ce(func_ce),
      .func_we(func_we),
      .func_addr(func_addr),
      .func_wdata(func_wdata),
      .func_mask(func_mask),
      .func_re(func_re),
      .func_raddr(func_raddr),
      .func_rdata(func_rdata),
      .func_ecc_corrected(func_ecc_corrected),
      .func_ecc_uncorrectable(func_ecc_uncorrectable),
      .func_stall(func_stall),
      .win_req(win_req),
      .win_gnt(win_gnt),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_wdata(mem_wdata),
      .mem_mask(mem_mask),
      .mem_re(mem_re),
      .mem_raddr(mem_raddr),
      .mem_rdata(mem_rdata),
      .mem_repair(mem_repair)
  );

  // test settings
  int unsigned fault_mode;
  int unsigned run_pct;
  int unsigned credit_delay_max;
  int unsigned errors = 0;

  // behavioural macro with stuck-at faults
  logic [DATA_W-1:0] store[DEPTH];
  logic [DATA_W-1:0] shadow[DEPTH];
  logic [1:0] read_valid_q;
  logic [1:0][DATA_W-1:0] read_data_q;

  // Faults 0 and 1 are stuck-at cells, 2 is none, and 3 and 4 invert one or two raw bits
  // of every third word as it is read.
  function automatic logic [DATA_W-1:0] faulty(logic [DATA_W-1:0] word, int unsigned addr);
    logic [DATA_W-1:0] result;
    int unsigned first;
    result = word;
    first  = addr % WIDTH;
    case (fault_mode)
      0: begin
        if (addr == 5) result[WIDTH-1] = 1'b1;
        if (addr == DEPTH - 3) result[0] = 1'b0;
      end
      1: begin
        result[0] = 1'b0;
        if (addr % 2 == 1) result[WIDTH-1] = 1'b1;
      end
      3: begin
        if (addr % 3 == 1) result[first] = ~result[first];
      end
      4: begin
        if (addr % 3 == 1) begin
          result[first] = ~result[first];
          result[(first+1+addr%(WIDTH-1))%WIDTH] = ~result[(first+1+addr%(WIDTH-1))%WIDTH];
        end
      end
      default: ;
    endcase
    return result & WIDTH_MASK;
  endfunction

  // A two-port macro writes on mem_ce and mem_we and reads on mem_re. A read in the cycle
  // of a write returns the word from before the edge.
  always_ff @(posedge clk) begin
    read_valid_q[0] <= 1'b0;
    if (mem_ce) begin
      if (int'(mem_addr) >= DEPTH) begin
        $error("macro address %0d out of range", mem_addr);
        errors++;
      end else if (mem_we) begin
        store[mem_addr] <= (store[mem_addr] & ~mem_mask) | (mem_wdata & mem_mask);
        if (func_stall) check_test_write();
      end else if (!TWO_PORT) begin
        read_valid_q[0] <= 1'b1;
        read_data_q[0]  <= faulty(store[mem_addr], int'(mem_addr));
      end
    end
    if (TWO_PORT && mem_re) begin
      if (int'(mem_raddr) >= DEPTH) begin
        $error("macro read address %0d out of range", mem_raddr);
        errors++;
      end else begin
        read_valid_q[0] <= 1'b1;
        read_data_q[0]  <= faulty(store[mem_raddr], int'(mem_raddr));
      end
      if (func_stall && mem_ce && mem_we && mem_addr == mem_raddr) begin
        $error("test write and read of address %0d in one cycle", mem_addr);
        errors++;
      end
    end
    read_valid_q[1] <= read_valid_q[0];
    read_data_q[1]  <= read_data_q[0];
  end

  // undefined outside the return cycle
  assign mem_rdata = read_valid_q[READ_LAT-1] ? read_data_q[READ_LAT-1] : {5{$urandom()}};

  // functional side keeps requesting throughout
  always_ff @(posedge clk) begin
    func_ce <= 1'($urandom_range(0, 1));
    func_we <= 1'($urandom_range(0, 1));
    func_addr <= ADDR_W'($urandom_range(0, DEPTH - 1)) | (ADDR_W'($urandom()) & ~ADDR_MASK);
    func_wdata <= {5{$urandom()}};
    func_mask <= {5{$urandom()}};
    func_re <= 1'($urandom_range(0, 1));
    func_raddr <= ADDR_W'($urandom_range(0, DEPTH - 1)) | (ADDR_W'($urandom()) & ~ADDR_MASK);
  end

  // Online windows of the safety build, the bench acting as engine and owner. A grant high
  // in cycle g counts when the request is still up in g + 1, and the owner then stalls from
  // g + 2 until the request falls.
  typedef struct {
    int unsigned due;
    int unsigned addr;
    logic [DATA_W-1:0] word;
  } window_read_t;

  window_read_t window_reads[$];
  logic window_gnt_q;
  logic window_granted_q;
  logic window_session = 1'b0;
  int unsigned windows = 0;
  int unsigned window_reads_done = 0;

  always_ff @(posedge clk or negedge win_rst_n) begin
    if (!win_rst_n) begin
      window_gnt_q <= 1'b0;
      window_granted_q <= 1'b0;
    end else begin
      window_gnt_q <= win_gnt;
      window_granted_q <= win_req && (window_gnt_q || window_granted_q);
    end
  end

  // hub model
  phase_e phase;
  int unsigned clk_count;
  int unsigned load_index;
  int unsigned hub_count;
  int unsigned start_cycle;
  logic lane_started;
  logic finish_seen;
  int unsigned abort_at;
  logic aborted;
  int unsigned credit_due[$];
  logic run_pick_q;
  logic hub_run;
  logic abort_now;
  logic pool_out_q;
  int unsigned grant_wait_q;
  int unsigned grants;
  gmb_prog_t prog;
  gmb_settings_t settings;

  function automatic logic [LOAD_DATA_W-1:0] load_word(int unsigned index);
    logic [LOAD_DATA_W-1:0] word;
    word = '0;
    if (index < PROG_ELEMS) begin
      word = prog.elems[index];
    end else if (index == LOAD_IDX_SETTINGS) begin
      word[3:0] = prog.elem_count;
      word[6:4] = settings.bg;
      word[7] = settings.col_fast;
      word[8] = settings.either_down;
      word[15:14] = settings.ecc;
      word[23:16] = settings.walk_passes;
    end else begin
      word[13:0]  = settings.row_first;
      word[29:16] = settings.row_last;
    end
    return word;
  endfunction

  // The run clock enable leaves the hub in the cycle in which fifo_low arrives, as the
  // scheduler's does, so the lane's run clock stops fail_stop_latency clk after fifo_low.
  assign abort_now = (phase == PHASE_RUN) && (abort_at != 0) && (hub_count == abort_at);
  assign hub_run   = (phase == PHASE_RUN) && run_pick_q && !hub_up.fifo_low && !abort_now;

  always_comb begin
    hub_down = hub_down_q;
    hub_down.run_en = hub_run;
    // the start waits for the last load word, as the controller's does
    hub_down.lane_start = hub_run && !lane_started && (hub_count >= start_cycle) &&
        !hub_down_q.load_valid;
    hub_down.run_abort = abort_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hub_down_q <= '0;
      clk_count <= 0;
      run_pick_q <= 1'b0;
      pool_out_q <= 1'b0;
      grant_wait_q <= 0;
    end else begin
      clk_count  <= clk_count + 1;
      hub_down_q <= '0;
      run_pick_q <= ($urandom_range(1, 100) <= run_pct);
      if (hub_up.fail_valid) begin
        credit_due.push_back(clk_count + $urandom_range(0, credit_delay_max));
      end
      if (credit_due.size() != 0 && credit_due[0] <= clk_count) begin
        void'(credit_due.pop_front());
        hub_down_q.fail_credit <= 1'b1;
      end

      // the controller's pool, granted to the busy lane after a random wait
      if (hub_up.pool_release) begin
        if (!pool_out_q) begin
          $error("pool released while not granted");
          errors++;
        end
        pool_out_q <= 1'b0;
      end else if (pool_out_q) begin
        // another lane's wait for the pool, now and then
        hub_down_q.pool_wait <= ($urandom_range(1, 100) <= 5);
      end else if (!pool_out_q && hub_up.lane_busy && phase == PHASE_RUN) begin
        if (grant_wait_q == 0) begin
          hub_down_q.pool_grant <= 1'b1;
          pool_out_q <= 1'b1;
          grants++;
          grant_wait_q <= $urandom_range(0, 2 * credit_delay_max);
        end else begin
          grant_wait_q <= grant_wait_q - 1;
        end
      end

      if (hub_run) begin
        hub_count <= hub_count + 1;
        if (hub_down.lane_start) lane_started <= 1'b1;
      end
      case (phase)
        PHASE_CLEAR: begin
          hub_down_q.run_clear <= 1'b1;
          phase <= PHASE_LOAD;
          load_index <= 0;
        end
        PHASE_LOAD: begin
          if ($urandom_range(0, 2) != 0) begin
            hub_down_q.load_valid <= 1'b1;
            hub_down_q.load_index <= LOAD_IDX_W'(load_index);
            hub_down_q.load_data <= load_word(load_index);
            load_index <= load_index + 1;
            if (load_index == 9) phase <= PHASE_RUN;
          end
        end
        PHASE_RUN: begin
          if (abort_now) phase <= PHASE_DRAIN;
          if (hub_up.lane_finish) finish_seen <= 1'b1;
          if (finish_seen && hub_up.mark_inf && !hub_up.lane_busy) phase <= PHASE_DRAIN;
        end
        default: ;
      endcase
    end
  end

  // entries sent once the wrapper has taken the abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted <= 1'b0;
    end else if (u_dut.hub_wrap_link.run_clear) begin
      aborted <= 1'b0;
    end else if (u_dut.hub_wrap_link.run_abort) begin
      aborted <= 1'b1;
    end
  end

  // reference model at the wrapper
  typedef struct {
    gmb_fail_t   fail;
    int unsigned issue;
  } expect_t;

  expect_t expect_q[$];

  // test writes issued and not yet seen at the pins, with the raw word each must write
  typedef struct {
    int unsigned addr;
    logic [DATA_W-1:0] word;
  } write_t;

  write_t write_q[$];
  logic writes_unchecked = 1'b0;

  // A write of the test port must be the oldest test write issued and carry its own word, in
  // injection modes the bits of its own pass.
  function automatic void check_test_write();
    write_t item;
    if (window_session || writes_unchecked) return;
    if (write_q.size() == 0) begin
      $error("test write of address %0d not issued", mem_addr);
      errors++;
      return;
    end
    item = write_q.pop_front();
    if (int'(mem_addr) != item.addr || (mem_wdata & WIDTH_MASK) != (item.word & WIDTH_MASK)) begin
      $error("test write of %h at address %0d, expected %h at %0d", mem_wdata & WIDTH_MASK,
             mem_addr, item.word & WIDTH_MASK, item.addr);
      errors++;
    end
  endfunction
  int unsigned wrap_count;
  int unsigned finish_expect;
  logic last_seen;
  int unsigned finish_count;
  int unsigned reads;
  int unsigned creads;
  int unsigned entries;
  int unsigned fail_entries;
  int unsigned inflight;
  int unsigned stop_inflight_max;
  int unsigned stop_inflight_peak = 0;
  logic [STAMP_W-1:0] prev_mark;
  logic prev_mark_inf;
  int unsigned fifo_level_max = 0;
  int unsigned fifo_low_clks = 0;
  int unsigned return_level_max = 0;
  logic order_valid;
  int unsigned order_elem;
  int unsigned order_walk;
  int unsigned order_op;
  int unsigned order_row;
  int unsigned order_col;

  // position after (row, col) in the order of the element, by its index in up order
  function automatic bit next_position(int unsigned elem, int unsigned row, int unsigned col,
                                       output int unsigned next_row, output int unsigned next_col);
    int unsigned rows;
    int unsigned cols;
    int unsigned first;
    int unsigned last;
    int unsigned height;
    int index;
    logic down;
    rows = cfg_rows(CFG);
    cols = cfg_col_mux(CFG);
    first = settings.row_first;
    last = (settings.row_last > rows - 1) ? rows - 1 : settings.row_last;
    height = last - first + 1;
    down = prog.elems[elem].dir == DIR_DOWN ||
        (prog.elems[elem].dir == DIR_EITHER && settings.either_down);
    index = settings.col_fast ? (row - first) * cols + col : col * height + (row - first);
    index = down ? index - 1 : index + 1;
    if (index < 0 || index >= int'(height * cols)) return 1'b0;
    next_row = settings.col_fast ? first + index / cols : first + index % height;
    next_col = settings.col_fast ? index % cols : index / height;
    return 1'b1;
  endfunction

  // first position in the order of the element
  function automatic void first_position(int unsigned elem, output int unsigned row,
                                         output int unsigned col);
    int unsigned last;
    logic down;
    last = (settings.row_last > cfg_rows(CFG) - 1) ? cfg_rows(CFG) - 1 : settings.row_last;
    down = prog.elems[elem].dir == DIR_DOWN ||
        (prog.elems[elem].dir == DIR_EITHER && settings.either_down);
    row = down ? last : settings.row_first;
    col = down ? cfg_col_mux(CFG) - 1 : 0;
  endfunction

  function automatic logic [1:0] cread_field(int unsigned elem, int unsigned op_index);
    return prog.elems[elem].arg[CREAD_LSB+2*op_index+:2];
  endfunction

  function automatic gmb_ecc_mode_e run_mode();
    return ECC ? settings.ecc : ECC_RAW;
  endfunction

  // raw word that a test write of the background leaves in the macro
  function automatic logic [DATA_W-1:0] written_word(logic [DATA_W-1:0] background,
                                                     int unsigned walk);
    logic [DATA_W-1:0] inject;
    inject = '0;
    if (run_mode() == ECC_INJECT1 || run_mode() == ECC_INJECT2) inject[walk] = 1'b1;
    if (run_mode() == ECC_INJECT2) inject[(walk+1)%WIDTH] = 1'b1;
    if (run_mode() == ECC_RAW) return background;
    return tb_encode(CFG, COLUMNS, background) ^ inject;
  endfunction

  // whether a read of raw word raw writes an entry, and the entry's data and code fields
  function automatic bit read_entry(logic [DATA_W-1:0] raw, logic [DATA_W-1:0] background,
                                    inout gmb_fail_t fail);
    logic [DATA_W-1:0] data;
    logic [SYND_W-1:0] syndrome;
    gmb_ecc_class_e ecc_class;
    logic data_fail;
    if (run_mode() == ECC_RAW) begin
      fail.fail_bits = raw ^ background;
      return raw != background;
    end
    tb_decode(CFG, COLUMNS, raw, data, syndrome, ecc_class);
    data_fail = data != background;
    fail.fail_bits = data ^ background;
    fail.syndrome = syndrome;
    fail.ecc_class = ecc_class;
    fail.info = 1'b0;
    case (run_mode())
      ECC_THROUGH: begin
        fail.info = ecc_class == CLASS_CORRECTED && !data_fail;
        return syndrome != '0 || data_fail;
      end
      ECC_INJECT1: return ecc_class != CLASS_CORRECTED || data_fail;
      default: return ecc_class != CLASS_UNCORRECTABLE;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    gmb_issue_t op;
    logic [DATA_W-1:0] expect_word;
    logic [DATA_W-1:0] read_word;
    logic [DATA_W-1:0] cread_word;
    logic cread_due;
    int unsigned next_row;
    int unsigned next_col;
    int unsigned next_addr;
    int unsigned order_row_next;
    int unsigned order_col_next;
    logic order_step;
    expect_t item;
    // the wrapper's logic sees the word after its own down stage
    if (u_dut.hub_wrap_link.run_clear) begin
      wrap_count <= 0;
      last_seen  <= 1'b0;
      order_valid = 1'b0;
    end else if (u_dut.hub_wrap_link.run_en) begin
      wrap_count <= wrap_count + 1;
      op = u_dut.u_lane.issue_lane_op;
      cread_due = 1'b0;
      if (op.valid) begin
        // position of the operation by the order of its element, independent of the issue stage
        order_step = order_valid && op.elem == order_elem && op.walk == order_walk;
        if (order_step) begin
          order_step = next_position(op.elem, order_row, order_col, order_row_next, order_col_next);
        end
        if (op.op != 0) begin
          order_row_next = order_row;
          order_col_next = order_col;
        end else if (!order_step) begin
          if (order_valid && (op.elem == order_elem && op.walk == order_walk ||
                              order_op + 1 != int'(prog.elems[order_elem].op_count) ||
                              next_position(
                  order_elem, order_row, order_col, next_row, next_col
              ))) begin
            $error("element %0d left at %0d,%0d op %0d", order_elem, order_row, order_col,
                   order_op);
            errors++;
          end
          first_position(op.elem, order_row_next, order_col_next);
        end
        if ((op.op != 0 && (!order_valid || op.elem != order_elem || op.op != order_op + 1)) ||
            op.row != ROW_W'(order_row_next) || op.col != COL_W'(order_col_next) ||
            op.addr != ADDR_W'(tb_logical_addr(
                CFG, order_row_next, order_col_next
            ))) begin
          $error("operation %0d of element %0d at %0d,%0d (address %0d), expected %0d,%0d", op.op,
                 op.elem, op.row, op.col, op.addr, order_row_next, order_col_next);
          errors++;
        end
        order_valid = 1'b1;
        order_elem = op.elem;
        order_walk = op.walk;
        order_op = op.op;
        order_row = order_row_next;
        order_col = order_col_next;

        expect_word = tb_background(CFG, int'(op.row), int'(op.col), op.bg, int'(op.walk),
                                    op.invert, run_mode() != ECC_RAW);
        if (op.write) begin
          // the concurrent read sees the macro before this write
          cread_due = TWO_PORT && cread_field(op.elem, op.op) == 2'b10 ||
              TWO_PORT && cread_field(op.elem, op.op) == 2'b11;
          if (cread_due) begin
            cread_due = next_position(op.elem, op.row, op.col, next_row, next_col);
          end
          if (cread_due) begin
            creads++;
            next_addr = tb_logical_addr(CFG, next_row, next_col);
            cread_word = tb_background(
              CFG,
              next_row,
              next_col,
              op.bg,
              int'(op.walk),
              cread_field(
                op.elem, op.op
              ) == 2'b11,
              run_mode() != ECC_RAW
            );
            if (!u_dut.hub_wrap_link.run_abort &&
                (!u_dut.u_lane.lane_collar_re || u_dut.u_lane.lane_collar_raddr != next_addr)) begin
              $error("concurrent read of %0d,%0d (address %0d) not issued", next_row, next_col,
                     next_addr);
              errors++;
            end
            read_word = faulty(shadow[next_addr], next_addr);
            item.fail = '0;
            if (read_entry(read_word, cread_word, item.fail)) begin
              item.fail.concurrent = 1'b1;
              item.fail.stamp = STAMP_W'(wrap_count + TEST_LAT + COMPARE_LAT);
              item.fail.addr = ADDR_W'(next_addr);
              item.fail.row = ROW_W'(next_row);
              item.fail.col = COL_W'(next_col);
              item.fail.elem = op.elem;
              item.fail.op = op.op;
              item.fail.bg = op.bg;
              item.fail.walk = op.walk;
              item.issue = wrap_count;
              expect_q.push_back(item);
            end
          end
          shadow[op.addr] = written_word(expect_word, int'(op.walk));
          if (!u_dut.hub_wrap_link.run_abort) begin
            write_q.push_back('{addr: int'(op.addr), word: shadow[op.addr]});
          end
        end else begin
          reads++;
          read_word = faulty(shadow[op.addr], int'(op.addr));
          item.fail = '0;
          if (read_entry(read_word, expect_word, item.fail)) begin
            item.fail.stamp = STAMP_W'(wrap_count + TEST_LAT + COMPARE_LAT);
            item.fail.addr = op.addr;
            item.fail.row = op.row;
            item.fail.col = op.col;
            item.fail.elem = op.elem;
            item.fail.op = op.op;
            item.fail.bg = op.bg;
            item.fail.walk = op.walk;
            item.issue = wrap_count;
            expect_q.push_back(item);
          end
        end
      end
      if (!cread_due && u_dut.u_lane.lane_collar_re) begin
        $error("concurrent read of address %0d not due", u_dut.u_lane.lane_collar_raddr);
        errors++;
      end
      if (u_dut.u_lane.issue_lane_last) begin
        if (last_seen) begin
          $error("second last issue cycle");
          errors++;
        end
        last_seen <= 1'b1;
        finish_expect <= wrap_count + TEST_LAT + 6;
      end
    end

    if (u_dut.u_lane.u_fail_fifo.count_q > fifo_level_max) begin
      fifo_level_max = u_dut.u_lane.u_fail_fifo.count_q;
    end
    if (u_dut.u_collar.return_count_q > return_level_max) begin
      return_level_max = u_dut.u_collar.return_count_q;
    end
    if (wrap_up.fifo_low) fifo_low_clks++;

    // up word
    if (wrap_up.fail_valid && aborted) begin
      $error("fail entry sent after the abort");
      errors++;
    end
    if (wrap_up.fail_valid && !aborted) begin
      entries++;
      if (!wrap_up.fail.info) fail_entries++;
      if (expect_q.size() == 0) begin
        $error("unexpected fail entry stamp %0d addr %0d", wrap_up.fail.stamp, wrap_up.fail.addr);
        errors++;
      end else begin
        item = expect_q.pop_front();
        if (wrap_up.fail != item.fail) begin
          $error(
              "fail entry mismatch: got stamp %0d addr %0d bits %h, expected stamp %0d addr %0d bits %h",
              wrap_up.fail.stamp, wrap_up.fail.addr, wrap_up.fail.fail_bits, item.fail.stamp,
              item.fail.addr, item.fail.fail_bits);
          errors++;
        end
      end
      if (wrap_up.fail.stamp < prev_mark || prev_mark_inf) begin
        $error("entry stamp %0d below the earlier mark %0d (inf %0b)", wrap_up.fail.stamp,
               prev_mark, prev_mark_inf);
        errors++;
      end
    end
    if (!u_dut.hub_wrap_link.run_clear && phase >= PHASE_RUN && wrap_up.mark < prev_mark) begin
      $error("mark went back from %0d to %0d", prev_mark, wrap_up.mark);
      errors++;
    end
    prev_mark <= wrap_up.mark;
    prev_mark_inf <= wrap_up.mark_inf;

    if (wrap_up.lane_finish) begin
      finish_count++;
      if (!last_seen || wrap_count != finish_expect ||
          wrap_up.finish_low != STAMP_LOW_W'(finish_expect)) begin
        $error("lane finish at W %0d low %0d, expected F %0d", wrap_count, wrap_up.finish_low,
               finish_expect);
        errors++;
      end
    end

    // window stall, pins and read data
    if (window_session && rst_n && func_stall != (window_granted_q && win_req)) begin
      $error("func_stall %0b, expected %0b from the window grant", func_stall,
             window_granted_q && win_req);
      errors++;
    end
    if (hub_wrap_win.open && (mem_ce != (hub_wrap_win.ce && (hub_wrap_win.we || !TWO_PORT)) ||
                              (TWO_PORT && mem_re != (hub_wrap_win.ce && !hub_wrap_win.we)))) begin
      $error("window operation on address %0d not on the macro pins", hub_wrap_win.addr);
      errors++;
    end
    if (hub_wrap_win.open && hub_wrap_win.ce && !hub_wrap_win.we) begin
      window_read_t window_read;
      window_read.due  = clk_count + READ_LAT;
      window_read.addr = int'(hub_wrap_win.addr);
      window_read.word = faulty(store[hub_wrap_win.addr], int'(hub_wrap_win.addr));
      window_reads.push_back(window_read);
    end
    if (window_reads.size() != 0 && window_reads[0].due <= clk_count) begin
      window_read_t window_read;
      window_read = window_reads.pop_front();
      window_reads_done++;
      if (window_read.due != clk_count || wrap_hub_win.rdata != window_read.word) begin
        $error("window read of address %0d returned %h, expected %h", window_read.addr,
               wrap_hub_win.rdata, window_read.word);
        errors++;
      end
    end

    // functional side in and out of test mode, left to the collar's own bench on ecc entries
    if (!ECC && (func_rdata != (mem_rdata & WIDTH_MASK) || func_ecc_corrected ||
                 func_ecc_uncorrectable)) begin
      $error("func_rdata differs from mem_rdata");
      errors++;
    end
    if (!ECC && !func_stall && (mem_ce != func_ce || mem_we != func_we ||
                        mem_addr != (func_addr & ADDR_MASK) ||
                        mem_wdata != (func_wdata & WIDTH_MASK) ||
                        mem_mask != (func_mask & WIDTH_MASK))) begin
      $error("functional request not passed to the macro");
      errors++;
    end
    if (TWO_PORT && !func_stall && (mem_re != func_re ||
                                    (func_re && mem_raddr != (func_raddr & ADDR_MASK)))) begin
      $error("functional read not passed to the read port");
      errors++;
    end
    if (!TWO_PORT && (mem_re || mem_raddr != '0)) begin
      $error("read port driven on a single-port macro");
      errors++;
    end
    if (func_stall && mem_ce && mem_we && mem_mask != WIDTH_MASK) begin
      $error("test write with a partial mask %h", mem_mask);
      errors++;
    end
  end

  // An abort drops the write held in the collar, so the writes of an aborted run are not
  // matched to the pins.
  always_ff @(posedge clk) begin
    if (u_dut.hub_wrap_link.run_clear) begin
      if (write_q.size() != 0 && !writes_unchecked) begin
        $error("%0d test writes issued and not written", write_q.size());
        errors++;
      end
      write_q.delete();
      writes_unchecked <= 1'b0;
    end else if (u_dut.hub_wrap_link.run_abort) begin
      writes_unchecked <= 1'b1;
    end
  end

  // Reads issued and not yet compared. The run clock can stop with every read of the last
  // T + 1 run cycles in flight, T the test path's read latency.
  always_ff @(posedge clk) begin
    if (u_dut.hub_wrap_link.run_clear || u_dut.hub_wrap_link.run_abort) begin
      inflight = 0;
    end else begin
      if (u_dut.lane_collar_ce && !u_dut.lane_collar_we || u_dut.lane_collar_re) inflight++;
      if (u_dut.lane_collar_pop) inflight--;
      if (inflight > TEST_LAT + 1) begin
        $error("%0d reads in flight, above %0d", inflight, TEST_LAT + 1);
        errors++;
      end
      if (!u_dut.hub_wrap_link.run_en && inflight > stop_inflight_max) begin
        stop_inflight_max = inflight;
      end
    end
  end

  task automatic run_test(input string name, input gmb_prog_t run_prog,
                          input gmb_settings_t run_settings, input int unsigned run_abort_at = 0);
    int unsigned wait_count;
    prog = run_prog;
    settings = run_settings;
    hub_count = 0;
    start_cycle = $urandom_range(0, 5);
    abort_at = run_abort_at;
    lane_started = 1'b0;
    finish_seen = 1'b0;
    finish_count = 0;
    reads = 0;
    creads = 0;
    entries = 0;
    fail_entries = 0;
    stop_inflight_max = 0;
    fifo_level_max = 0;
    fifo_low_clks = 0;
    return_level_max = 0;
    @(posedge clk);
    phase <= PHASE_CLEAR;
    wait_count = 0;
    while (phase != PHASE_DRAIN && wait_count < TIMEOUT) begin
      @(posedge clk);
      wait_count++;
    end
    repeat (2 * LINK_STAGES + 40) @(posedge clk);
    phase <= PHASE_IDLE;
    repeat (2 * LINK_STAGES + 4) @(posedge clk);
    if (wait_count >= TIMEOUT) begin
      $error("%s: time-out", name);
      errors++;
    end
    if (expect_q.size() != 0 && run_abort_at == 0) begin
      $error("%s: %0d fail entries never sent", name, expect_q.size());
      errors++;
    end
    expect_q.delete();
    if (finish_count != ((run_abort_at == 0) ? 1 : 0)) begin
      $error("%s: %0d lane finish pulses", name, finish_count);
      errors++;
    end
    if (run_abort_at == 0 && (pool_out_q || u_dut.pool_held_q)) begin
      $error("%s: pool not released after the run", name);
      errors++;
    end
    if (func_stall || !wrap_up.mark_inf || wrap_up.lane_busy ||
        (run_abort_at == 0 && wrap_up.lane_fail != (fail_entries != 0))) begin
      $error("%s: wrapper not idle after the run", name);
      errors++;
    end
    // without spares the wrapper gives the verdict, not analysed in modes 1 to 3
    if (run_abort_at == 0 && (!wrap_up.bira.done ||
                              wrap_up.bira.not_analysed != (run_mode() != ECC_RAW) ||
                              wrap_up.bira.repairable != (run_mode() == ECC_RAW &&
                                                          fail_entries == 0))) begin
      $error("%s: verdict done %0b not analysed %0b repairable %0b", name, wrap_up.bira.done,
             wrap_up.bira.not_analysed, wrap_up.bira.repairable);
      errors++;
    end
    if (stop_inflight_max > stop_inflight_peak) stop_inflight_peak = stop_inflight_max;
    $display("%s: %0d reads, %0d concurrent reads, %0d entries, %0d of them fails, %0d clk", name,
             reads, creads, entries, fail_entries, wait_count);
    $display("%s: fail fifo level up to %0d, fifo_low in %0d clk, read buffer level up to %0d",
             name, fifo_level_max, fifo_low_clks, return_level_max);
    $display("%s: up to %0d reads in flight at a stop", name, stop_inflight_max);
  endtask

  // one window of a few consecutive words, read and written at random
  task automatic run_window(input int unsigned words);
    gmb_win_down_t operation;
    int unsigned base;
    int unsigned wait_count;
    logic grant_early;
    base = $urandom_range(0, DEPTH - words);
    grant_early = $urandom_range(0, 3) == 0;
    window_session = 1'b1;
    @(posedge clk);
    if (grant_early) win_gnt <= 1'b1;
    @(posedge clk);
    win_req <= 1'b1;
    if (!grant_early) begin
      repeat ($urandom_range(0, 6)) @(posedge clk);
      win_gnt <= 1'b1;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      win_gnt <= 1'b0;
    end
    wait_count = 0;
    while (!func_stall && wait_count < 20) begin
      @(posedge clk);
      wait_count++;
    end
    if (!func_stall) begin
      $error("window of %0d words never granted", words);
      errors++;
    end

    for (int unsigned index = 0; index < 3 * words; index++) begin
      operation = '0;
      operation.open = 1'b1;
      operation.ce = $urandom_range(0, 5) != 0;
      operation.we = $urandom_range(0, 2) == 0;
      operation.addr = ADDR_W'(base + $urandom_range(0, words - 1));
      operation.wdata = {5{$urandom()}};
      hub_wrap_win <= operation;
      @(posedge clk);
    end

    // release once the last read has returned
    operation = '0;
    operation.open = 1'b1;
    hub_wrap_win <= operation;
    repeat (READ_LAT + 1) @(posedge clk);
    hub_wrap_win <= '0;
    win_req <= 1'b0;
    win_gnt <= 1'b0;
    repeat (3) @(posedge clk);
    windows++;

    // a request withdrawn in the cycle of its first grant opens no window
    win_req <= 1'b1;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    win_gnt <= 1'b1;
    @(posedge clk);
    win_req <= 1'b0;
    win_gnt <= 1'b0;
    repeat (3) @(posedge clk);
    window_session = 1'b0;
  endtask

  task automatic run_windows(input string name, input int unsigned count);
    int unsigned reads_before;
    if (!SAFETY) return;
    reads_before = window_reads_done;
    for (int unsigned index = 0; index < count; index++) begin
      run_window($urandom_range(1, 8));
    end
    $display("%s: %0d windows, %0d window reads", name, count, window_reads_done - reads_before);
  endtask

  // Every mode on an ecc entry: walking one over all W passes, so that the injected bits
  // visit every raw bit, a checkerboard, concurrent reads and an abort.
  task automatic run_ecc_tests();
    gmb_prog_t march;
    gmb_prog_t custom;
    gmb_settings_t run_settings;
    string mode_name;
    gmb_ecc_mode_e ecc_mode;
    march = TWO_PORT ? PROG_MARCH_CM_2P : PROG_MARCH_CM;
    for (int mode = ECC_RAW; mode <= ECC_INJECT2; mode++) begin
      ecc_mode = gmb_ecc_mode_e'(mode);
      mode_name = ecc_mode.name();
      run_settings = '0;
      run_settings.ecc = gmb_ecc_mode_e'(mode);
      run_settings.bg = BG_WALK1;
      run_settings.row_last = '1;
      run_test({"march_cm_walk1_", mode_name}, march, run_settings);

      run_settings.bg = BG_CHECKER;
      run_settings.either_down = 1'b1;
      run_test({"march_cm_checker_", mode_name}, march, run_settings);

      // concurrent reads on several writes of an element, column-fast, walking zero
      custom = '0;
      custom.elem_count = 4'd3;
      custom.elems[0] = ELEM_UP_W0;
      custom.elems[1] = '{arg: 24'hBE302E, op_count: 3'd4, reserved: '0, dir: DIR_DOWN};
      custom.elems[2] = '{arg: 24'h00C009, op_count: 3'd2, reserved: '0, dir: DIR_EITHER};
      run_settings = '0;
      run_settings.ecc = gmb_ecc_mode_e'(mode);
      run_settings.bg = BG_WALK0;
      run_settings.walk_passes = 8'd3;
      run_settings.col_fast = 1'b1;
      run_settings.row_first = 14'd2;
      run_settings.row_last = 14'd9;
      run_test({"creads_walk0_", mode_name}, custom, run_settings);
    end

    run_settings = '0;
    run_settings.ecc = ECC_INJECT1;
    run_settings.bg = BG_ROW_STRIPE;
    run_settings.row_last = '1;
    run_test("march_cm_abort_INJECT1", march, run_settings, $urandom_range(60, 300));
    run_settings.ecc = ECC_THROUGH;
    run_test("march_cm_after_abort_THROUGH", march, run_settings);

    // a stop can find RL + 2 reads in flight, which the return buffer must hold
    if (stop_inflight_peak != TEST_LAT + 1) begin
      $error("up to %0d reads in flight at a stop, expected %0d", stop_inflight_peak, TEST_LAT + 1);
      errors++;
    end
  endtask

  initial begin
    gmb_prog_t custom;
    gmb_settings_t run_settings;
    if (!$value$plusargs("fault=%d", fault_mode)) fault_mode = 0;
    if (!$value$plusargs("run_pct=%d", run_pct)) run_pct = 70;
    if (!$value$plusargs("credit_delay=%d", credit_delay_max)) credit_delay_max = 12;
    phase = PHASE_IDLE;
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      store[addr]  = {5{$urandom()}} & WIDTH_MASK;
      shadow[addr] = store[addr];
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    win_rst_n = 1'b1;
    repeat (3) @(posedge clk);
    if (ECC) begin
      run_ecc_tests();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
    run_windows("windows_first", 4);

    run_settings = '0;
    run_settings.bg = BG_CHECKER;
    run_settings.row_first = '0;
    run_settings.row_last = '1;
    run_test("march_cm_checker", PROG_MARCH_CM, run_settings);
    run_windows("windows_after_march_cm", 4);

    // pause, column-fast, either down, clipped range, walking one over two passes
    custom = '0;
    custom.elem_count = 4'd5;
    custom.elems[0] = ELEM_UP_W0;
    custom.elems[1] = '{arg: 24'd3, op_count: 3'd1, reserved: '0, dir: DIR_PAUSE};
    custom.elems[2] = ELEM_UP_R0_W1;
    custom.elems[3] = '{arg: 24'h000009, op_count: 3'd2, reserved: '0, dir: DIR_EITHER};
    custom.elems[4] = '{arg: 24'h000001, op_count: 3'd1, reserved: '0, dir: DIR_DOWN};
    run_settings = '0;
    run_settings.bg = BG_WALK1;
    run_settings.walk_passes = 8'd2;
    run_settings.col_fast = 1'b1;
    run_settings.either_down = 1'b1;
    run_settings.row_first = 14'd1;
    run_settings.row_last = 14'd40;
    run_test("custom_walk1", custom, run_settings);

    // nothing to issue: empty range and no pause
    run_settings = '0;
    run_settings.row_first = 14'd3000;
    run_settings.row_last = 14'd3001;
    run_test("empty_range", PROG_MARCH_X, run_settings);

    run_settings = '0;
    run_settings.bg = BG_COL_STRIPE;
    run_settings.row_last = '1;
    run_test("march_x_col_stripe", PROG_MARCH_X, run_settings);

    // abort in the middle of a run, then a full run again
    run_settings = '0;
    run_settings.bg = BG_ROW_STRIPE;
    run_settings.row_last = '1;
    run_test("march_cm_abort", PROG_MARCH_CM, run_settings, $urandom_range(60, 300));
    run_test("march_cm_after_abort", PROG_MARCH_CM, run_settings);

    // built-in two-port program, as March C- on a single-port macro
    run_settings = '0;
    run_settings.bg = BG_CHECKER;
    run_settings.row_last = '1;
    run_test("march_cm_2p_checker", PROG_MARCH_CM_2P, run_settings);

    // concurrent reads on several writes of an element, column-fast, walking zero
    custom = '0;
    custom.elem_count = 4'd4;
    custom.elems[0] = ELEM_UP_W0;
    custom.elems[1] = '{arg: 24'hBE302E, op_count: 3'd4, reserved: '0, dir: DIR_DOWN};
    custom.elems[2] = '{arg: 24'h002000, op_count: 3'd1, reserved: '0, dir: DIR_PAUSE};
    custom.elems[3] = '{arg: 24'h00C009, op_count: 3'd2, reserved: '0, dir: DIR_EITHER};
    run_settings = '0;
    run_settings.bg = BG_WALK0;
    run_settings.walk_passes = 8'd2;
    run_settings.col_fast = 1'b1;
    run_settings.row_first = 14'd2;
    run_settings.row_last = 14'd9;
    run_test("creads_walk0", custom, run_settings);

    // one row, then one position
    run_settings = '0;
    run_settings.bg = BG_COL_STRIPE;
    run_settings.row_first = 14'd6;
    run_settings.row_last = 14'd6;
    run_test("march_cm_2p_one_row", PROG_MARCH_CM_2P, run_settings);
    run_settings.col_fast = 1'b1;
    run_settings.either_down = 1'b1;
    run_settings.row_first = 14'd3;
    run_settings.row_last = 14'd4;
    run_test("march_cm_2p_two_rows", PROG_MARCH_CM_2P, run_settings);

    run_settings = '0;
    run_settings.bg = BG_ROW_STRIPE;
    run_settings.row_last = '1;
    run_test("march_cm_2p_abort", PROG_MARCH_CM_2P, run_settings, $urandom_range(60, 300));
    run_test("march_cm_2p_after_abort", PROG_MARCH_CM_2P, run_settings);
    run_windows("windows_after_abort", 4);

    if (grants == 0) begin
      $error("the pool was never granted");
      errors++;
    end
    if (SAFETY && (windows == 0 || window_reads_done == 0)) begin
      $error("%0d windows with %0d reads", windows, window_reads_done);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
