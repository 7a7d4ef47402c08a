module gmb_regs_safety
  import gmb_pkg::*;
  import gmb_regs_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 1,
    parameter int unsigned NUM_CTRLS = 1,
    parameter bit SAFETY_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // accept stage
    input gmb_regs_req_t regs_safety_req,
    input logic regs_safety_load,
    input logic regs_safety_accept,

    // execute stage
    output logic safety_regs_hit,
    output logic [ERR_W-1:0] safety_regs_fail,
    output logic safety_regs_effect,
    output logic safety_regs_pending,
    output logic [REG_DATA_W-1:0] safety_regs_rdata,

    output gmb_online_cfg_t regs_online_cfg,
    output logic [CTRL_MAX-1:0] regs_safety_clear,
    output logic [CTRL_IDX_W-1:0] regs_hub_fault_sel,
    input gmb_fault_rec_t hub_regs_fault,
    input gmb_safety_status_t hub_regs_safety,
    output logic [CTRL_IDX_W-1:0] regs_hub_online_sel,
    input gmb_online_status_t hub_regs_online
);

  localparam logic [WINDOW_W-1:0] ONLINE_WORDS_RESET = 7'd16;
  localparam logic [ONLINE_INTERVAL_W-1:0] ONLINE_INTERVAL_RESET = 24'd4096;
  localparam logic [ONLINE_TIMEOUT_W-1:0] ONLINE_TIMEOUT_RESET = 16'd256;
  localparam logic [MACRO_MAX-1:0] MACRO_MASK = MACRO_MAX'((MACRO_MAX + 1)'(1) << NUM_MACROS) - 1'b1;
  localparam logic [CTRL_MAX-1:0] CTRL_MASK = CTRL_MAX'((CTRL_MAX + 1)'(1) << NUM_CTRLS) - 1'b1;

  // one bit per register, or per word of a register array
  typedef struct packed {
    logic safety_status;
    logic safety_clear;
    logic fault_sel;
    logic fault_info;
    logic fault_where;
    logic online_ctrl;
    logic online_words;
    logic online_interval;
    logic online_timeout;
    logic [MACRO_WORDS-1:0] online_macro;
    logic online_sel;
    logic online_count;
    logic online_status;
  } gmb_safety_decode_t;

  // execute stage
  gmb_safety_decode_t decode_d;
  gmb_safety_decode_t exec_decode_q;
  logic exec_valid_q;
  logic exec_write_q;
  logic exec_partial_q;
  logic [REG_DATA_W-1:0] exec_wdata_q;
  logic unused_log_ctrl;

  // registers
  logic [CTRL_MAX-1:0] safety_clear_q;
  logic [CTRL_IDX_W-1:0] fault_sel_q;
  logic [CTRL_IDX_W-1:0] online_sel_q;
  gmb_online_cfg_t online_cfg_q;
  logic [REG_DATA_W-1:0] rdata_q;

  // execute results
  logic [REG_DATA_W-1:0] read_data;
  logic [ERR_W-1:0] fail;
  logic do_safety_clear;
  logic write_fault_sel;
  logic write_online_ctrl;
  logic write_online_words;
  logic write_online_interval;
  logic write_online_timeout;
  logic [MACRO_WORDS-1:0] write_online_macro;
  logic write_online_sel;

  // address decode, in the accept stage; the production build maps none of these
  always_comb begin
    decode_d = '0;
    if (SAFETY_BUILD && !regs_safety_req.log_pop) begin
      unique casez (regs_safety_req.addr)
        REG_SAFETY_STATUS: decode_d.safety_status = 1'b1;
        REG_SAFETY_CLEAR: decode_d.safety_clear = 1'b1;
        REG_FAULT_SEL: decode_d.fault_sel = 1'b1;
        REG_FAULT_INFO: decode_d.fault_info = 1'b1;
        REG_FAULT_WHERE: decode_d.fault_where = 1'b1;
        REG_ONLINE_CTRL: decode_d.online_ctrl = 1'b1;
        REG_ONLINE_WORDS: decode_d.online_words = 1'b1;
        REG_ONLINE_INTERVAL: decode_d.online_interval = 1'b1;
        REG_ONLINE_TIMEOUT: decode_d.online_timeout = 1'b1;
        {
          REG_ONLINE_MACRO0[REG_ADDR_W-1:4], 4'b??00
        } :
        decode_d.online_macro[regs_safety_req.addr[3:2]] = 1'b1;
        REG_ONLINE_SEL: decode_d.online_sel = 1'b1;
        REG_ONLINE_COUNT: decode_d.online_count = 1'b1;
        REG_ONLINE_STATUS: decode_d.online_status = 1'b1;
        default: decode_d = '0;
      endcase
    end
  end

  gmb_regs_stage #(
      .DECODE_W($bits(gmb_safety_decode_t)),
      .WDATA_W (REG_DATA_W)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .area_stage_decode(decode_d),
      .area_stage_write(regs_safety_req.write),
      .area_stage_strb_bad(regs_safety_req.strb_bad),
      .area_stage_wdata(regs_safety_req.wdata),
      .area_stage_load(regs_safety_load),
      .area_stage_accept(regs_safety_accept),
      .stage_area_valid_q(exec_valid_q),
      .stage_area_decode_q(exec_decode_q),
      .stage_area_write_q(exec_write_q),
      .stage_area_partial_q(exec_partial_q),
      .stage_area_wdata_q(exec_wdata_q)
  );

  // a log pop of the TDR is executed by the log area
  assign unused_log_ctrl = ^regs_safety_req.log_ctrl;

  // execute
  always_comb begin
    fail = '0;
    write_fault_sel = 1'b0;
    write_online_words = 1'b0;
    write_online_sel = 1'b0;

    if (exec_decode_q.safety_status || exec_decode_q.fault_info || exec_decode_q.fault_where ||
        exec_decode_q.online_count || exec_decode_q.online_status) begin
      fail[ERR_READ_ONLY] = exec_write_q;
    end

    if (exec_decode_q.fault_sel && exec_write_q) begin
      if (ctrl_absent(exec_wdata_q[CTRL_IDX_W-1:0], NUM_CTRLS)) begin
        fail[ERR_BAD_VALUE] = 1'b1;
      end else begin
        write_fault_sel = 1'b1;
      end
    end

    if (exec_decode_q.online_words && exec_write_q) begin
      if (exec_wdata_q[WINDOW_W-1:0] == '0 ||
          exec_wdata_q[WINDOW_W-1:0] > WINDOW_W'(WINDOW_MAX) ||
          exec_wdata_q[REG_DATA_W-1:WINDOW_W] != '0) begin
        fail[ERR_BAD_VALUE] = 1'b1;
      end else begin
        write_online_words = 1'b1;
      end
    end

    if (exec_decode_q.online_sel && exec_write_q) begin
      if (ctrl_absent(exec_wdata_q[CTRL_IDX_W-1:0], NUM_CTRLS)) begin
        fail[ERR_BAD_VALUE] = 1'b1;
      end else begin
        write_online_sel = 1'b1;
      end
    end

    do_safety_clear = exec_decode_q.safety_clear && exec_write_q &&
        ((exec_wdata_q[CTRL_MAX-1:0] & CTRL_MASK) != '0);
    write_online_ctrl = exec_decode_q.online_ctrl && exec_write_q;
    write_online_interval = exec_decode_q.online_interval && exec_write_q;
    write_online_timeout = exec_decode_q.online_timeout && exec_write_q;
    write_online_macro = exec_write_q ? exec_decode_q.online_macro : '0;

    // a partial write changes nothing, the register block answers it with BAD_VALUE
    if (exec_partial_q) begin
      do_safety_clear = 1'b0;
      write_fault_sel = 1'b0;
      write_online_ctrl = 1'b0;
      write_online_words = 1'b0;
      write_online_interval = 1'b0;
      write_online_timeout = 1'b0;
      write_online_macro = '0;
      write_online_sel = 1'b0;
    end
  end

  // read data, an and-or of the decoded registers
  always_comb begin
    read_data = '0;
    if (exec_decode_q.safety_status) begin
      read_data = read_data | {
        7'd0,
        hub_regs_safety.powerup_active,
        hub_regs_safety.powerup_pass,
        hub_regs_safety.powerup_done,
        hub_regs_safety.safety_error
      };
    end
    if (exec_decode_q.fault_sel) begin
      read_data = read_data | REG_DATA_W'(fault_sel_q);
    end
    if (exec_decode_q.fault_info) begin
      read_data = read_data | {
        17'd0,
        hub_regs_fault.elem,
        1'b0,
        hub_regs_fault.macro,
        1'b0,
        hub_regs_fault.cause,
        hub_regs_fault.valid
      };
    end
    if (exec_decode_q.fault_where) begin
      read_data = read_data | REG_DATA_W'(hub_regs_fault.where);
    end
    if (exec_decode_q.online_ctrl) begin
      read_data = read_data | REG_DATA_W'(online_cfg_q.enable);
    end
    if (exec_decode_q.online_words) begin
      read_data = read_data | REG_DATA_W'(online_cfg_q.words);
    end
    if (exec_decode_q.online_interval) begin
      read_data = read_data | REG_DATA_W'(online_cfg_q.interval);
    end
    if (exec_decode_q.online_timeout) begin
      read_data = read_data | REG_DATA_W'(online_cfg_q.timeout);
    end
    for (int unsigned word = 0; word < MACRO_WORDS; word++) begin
      if (exec_decode_q.online_macro[word]) begin
        read_data = read_data | online_cfg_q.macro_en[word*REG_DATA_W+:REG_DATA_W];
      end
    end
    if (exec_decode_q.online_sel) begin
      read_data = read_data | REG_DATA_W'(online_sel_q);
    end
    if (exec_decode_q.online_count) begin
      read_data = read_data | {hub_regs_online.timeouts, hub_regs_online.windows};
    end
    if (exec_decode_q.online_status) begin
      read_data = read_data | {
        21'd0,
        hub_regs_online.macro,
        1'b0,
        hub_regs_online.restore,
        hub_regs_online.open,
        hub_regs_online.req
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (exec_valid_q) begin
      rdata_q <= exec_write_q ? '0 : read_data;
    end
  end

  // register state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_sel_q <= '0;
      online_sel_q <= '0;
      online_cfg_q <= '{
          enable: '0,
          words: ONLINE_WORDS_RESET,
          interval: ONLINE_INTERVAL_RESET,
          timeout: ONLINE_TIMEOUT_RESET,
          macro_en: '0
      };
    end else if (exec_valid_q) begin
      if (write_fault_sel) begin
        fault_sel_q <= exec_wdata_q[CTRL_IDX_W-1:0];
      end
      if (write_online_sel) begin
        online_sel_q <= exec_wdata_q[CTRL_IDX_W-1:0];
      end
      if (write_online_ctrl) begin
        online_cfg_q.enable <= exec_wdata_q[CTRL_MAX-1:0] & CTRL_MASK;
      end
      if (write_online_words) begin
        online_cfg_q.words <= exec_wdata_q[WINDOW_W-1:0];
      end
      if (write_online_interval) begin
        online_cfg_q.interval <= exec_wdata_q[ONLINE_INTERVAL_W-1:0];
      end
      if (write_online_timeout) begin
        online_cfg_q.timeout <= exec_wdata_q[ONLINE_TIMEOUT_W-1:0];
      end
      for (int unsigned word = 0; word < MACRO_WORDS; word++) begin
        if (write_online_macro[word]) begin
          online_cfg_q.macro_en[word*REG_DATA_W+:REG_DATA_W] <=
              exec_wdata_q & MACRO_MASK[word*REG_DATA_W+:REG_DATA_W];
        end
      end
    end
  end

  // side effects, one cycle each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      safety_clear_q <= '0;
    end else begin
      safety_clear_q <= (exec_valid_q && do_safety_clear) ? (exec_wdata_q[CTRL_MAX-1:0] & CTRL_MASK) : '0;
    end
  end

  // outputs
  assign safety_regs_hit = (exec_decode_q != '0);
  assign safety_regs_fail = fail;
  assign safety_regs_effect = exec_valid_q && do_safety_clear;
  assign safety_regs_pending = (safety_clear_q != '0);
  assign safety_regs_rdata = rdata_q;

  assign regs_online_cfg = online_cfg_q;
  assign regs_safety_clear = safety_clear_q;
  assign regs_hub_fault_sel = fault_sel_q;
  assign regs_hub_online_sel = online_sel_q;

endmodule
