module gmb_tck_bridge
  import gmb_pkg::*;
#(
    parameter int unsigned SNAPSHOT_W  = 27,
    parameter int unsigned SYNC_STAGES = 2
) (
    // tck side
    input logic tck,
    input logic trst_n,
    input logic tdr_bridge_reg_go,
    input logic tdr_bridge_reg_write,
    input logic [REG_ADDR_W-1:0] tdr_bridge_reg_addr,
    input logic [REG_DATA_W-1:0] tdr_bridge_reg_wdata,
    input logic tdr_bridge_log_go,
    input logic tdr_bridge_log_pop,
    input logic [CTRL_IDX_W-1:0] tdr_bridge_log_ctrl,
    input logic [CTRL_IDX_W-1:0] tdr_bridge_log_sel,
    output logic bridge_tdr_sys_up,
    output logic bridge_tdr_reg_busy,
    output logic bridge_tdr_log_busy,
    output logic bridge_tdr_reg_done,
    output logic bridge_tdr_log_done,
    output gmb_acc_status_e bridge_tdr_status,
    output logic [REG_DATA_W-1:0] bridge_tdr_rdata,
    output logic [SNAPSHOT_W-1:0] bridge_tdr_snapshot,
    output logic bridge_tdr_snapshot_valid,
    output logic bridge_tdr_head_valid,
    output gmb_log_t bridge_tdr_head,
    output logic [CTRL_IDX_W-1:0] bridge_tdr_head_ctrl,

    // clk side
    input logic clk,
    input logic rst_n,
    output logic bridge_regs_valid,
    input logic regs_bridge_ready,
    output logic bridge_regs_write,
    output logic [REG_ADDR_W-1:0] bridge_regs_addr,
    output logic [REG_DATA_W-1:0] bridge_regs_wdata,
    output logic bridge_regs_log_pop,
    output logic [CTRL_IDX_W-1:0] bridge_regs_log_ctrl,
    input logic regs_bridge_rsp_valid,
    input logic regs_bridge_rsp_error,
    input logic [REG_DATA_W-1:0] regs_bridge_rsp_rdata,
    output logic [CTRL_IDX_W-1:0] bridge_access_log_ctrl,
    input logic access_bridge_log_valid,
    input gmb_log_t access_bridge_log_entry,
    input logic [SNAPSHOT_W-1:0] access_bridge_snapshot
);

  // transfer kinds, each one bit away from XFER_NONE
  typedef enum logic [1:0] {
    XFER_NONE = 2'b00,
    XFER_REG  = 2'b01,
    XFER_POP  = 2'b10
  } gmb_xfer_e;

  typedef enum logic [2:0] {
    TCK_SETTLE,
    TCK_FLUSH,
    TCK_RELEASE,
    TCK_IDLE,
    TCK_BUSY,
    TCK_DONE
  } gmb_tck_state_e;

  typedef enum logic [2:0] {
    SYS_SETTLE,
    SYS_IDLE,
    SYS_DECIDE,
    SYS_ISSUE,
    SYS_RESPONSE,
    SYS_SAMPLE,
    SYS_ACK
  } gmb_sys_state_e;

  typedef enum logic [1:0] {
    OWNER_REFRESH,
    OWNER_REG,
    OWNER_LOG
  } gmb_owner_e;

  typedef struct packed {
    gmb_xfer_e kind;
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
    logic [CTRL_IDX_W-1:0] ctrl;
  } gmb_bridge_req_t;

  // the abort flag travels beside this, as the only bit that rst_n changes
  typedef struct packed {
    logic error;
    logic [REG_DATA_W-1:0] rdata;
    logic [SNAPSHOT_W-1:0] snapshot;
    logic head_valid;
    gmb_log_t head;
    logic [CTRL_IDX_W-1:0] ctrl;
  } gmb_bridge_rsp_t;

  localparam int unsigned SAMPLE_WAIT = 3;
  localparam int unsigned WAIT_W = 2;

  // levels and buses that cross
  logic tck_sys_req_q;
  gmb_bridge_req_t tck_sys_req_data;
  logic sys_tck_ack_q;
  logic sys_tck_abort_q;
  gmb_bridge_rsp_t sys_tck_rsp_q;

  // tck side

  logic tck_sys_rst_n;
  logic tck_sys_up_q;
  logic tck_ack_sync;
  gmb_tck_state_e tck_state_q;
  gmb_owner_e tck_owner_q;
  logic tck_reg_pending_q;
  logic tck_reg_write_q;
  logic [REG_ADDR_W-1:0] tck_reg_addr_q;
  logic [REG_DATA_W-1:0] tck_reg_wdata_q;
  logic tck_log_pending_q;
  logic tck_log_pop_q;
  logic [CTRL_IDX_W-1:0] tck_log_ctrl_q;
  gmb_xfer_e tck_req_kind_q;
  logic tck_req_write_q;
  logic [REG_ADDR_W-1:0] tck_req_addr_q;
  logic [REG_DATA_W-1:0] tck_req_wdata_q;
  logic [CTRL_IDX_W-1:0] tck_req_ctrl_q;
  logic tck_issue;
  logic tck_complete;
  logic tck_done;
  logic tck_rsp_abort_q;
  gmb_bridge_rsp_t tck_rsp_q;
  gmb_owner_e tck_owner_next;
  gmb_bridge_req_t tck_req_next;
  logic tck_snapshot_valid_q;
  logic [SNAPSHOT_W-1:0] tck_snapshot_q;
  logic tck_head_valid_q;
  gmb_log_t tck_head_q;
  logic [CTRL_IDX_W-1:0] tck_head_ctrl_q;

  gmb_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_tck_sys_rst_sync (
      .clk(tck),
      .rst_n(rst_n),
      .sync_rst_n(tck_sys_rst_n)
  );

  // the tck side reads the system reset through this one flop, because the synchronizer
  // output falls asynchronously and flops sampling it directly could disagree. the choice
  // of the next transfer reads the synchronizer output as well.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_sys_up_q <= 1'b0;
    end else begin
      tck_sys_up_q <= tck_sys_rst_n;
    end
  end

  // reads high until the real level arrives, so the settle state waits for it
  gmb_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_tck_ack_sync (
      .clk(tck),
      .rst_n(trst_n),
      .sync_in(sys_tck_ack_q),
      .sync_out(tck_ack_sync)
  );

  // pending requests from the TDRs
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_reg_pending_q <= 1'b0;
    end else if (!tck_sys_up_q) begin
      tck_reg_pending_q <= 1'b0;
    end else if (tdr_bridge_reg_go) begin
      tck_reg_pending_q <= 1'b1;
    end else if (tck_issue && tck_owner_next == OWNER_REG) begin
      tck_reg_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge tck) begin
    if (!tck_sys_up_q) begin
      tck_reg_write_q <= 1'b0;
      tck_reg_addr_q  <= '0;
      tck_reg_wdata_q <= '0;
    end else if (tdr_bridge_reg_go) begin
      tck_reg_write_q <= tdr_bridge_reg_write;
      tck_reg_addr_q  <= tdr_bridge_reg_addr;
      tck_reg_wdata_q <= tdr_bridge_reg_wdata;
    end
  end

  // a pending pop is kept until it is issued, a pending fetch may be replaced
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_log_pending_q <= 1'b0;
      tck_log_pop_q <= 1'b0;
      tck_log_ctrl_q <= '0;
    end else if (!tck_sys_up_q) begin
      tck_log_pending_q <= 1'b0;
      tck_log_pop_q <= 1'b0;
    end else if (tdr_bridge_log_go && !(tck_log_pending_q && tck_log_pop_q)) begin
      tck_log_pending_q <= 1'b1;
      tck_log_pop_q <= tdr_bridge_log_pop;
      tck_log_ctrl_q <= tdr_bridge_log_ctrl;
    end else if (tck_issue && tck_owner_next == OWNER_LOG) begin
      tck_log_pending_q <= 1'b0;
      tck_log_pop_q <= 1'b0;
    end
  end

  // next transfer. a queued access also waits for the reset synchronizer itself, because
  // tck_sys_up_q still reads 1 at the first edge after tck was stopped over rst_n. where
  // rst_n falls at the issuing edge, flops may disagree on the kind and owner, but the
  // system side is then in reset and answers the transfer aborted whatever it carries.
  always_comb begin
    tck_owner_next = OWNER_REFRESH;
    tck_req_next = tck_sys_req_data;
    tck_req_next.kind = XFER_NONE;
    tck_req_next.ctrl = tdr_bridge_log_sel;
    if (tck_sys_rst_n) begin
      if (tck_reg_pending_q) begin
        tck_owner_next = OWNER_REG;
        tck_req_next.kind = XFER_REG;
        tck_req_next.write = tck_reg_write_q;
        tck_req_next.addr = tck_reg_addr_q;
        tck_req_next.wdata = tck_reg_wdata_q;
      end else if (tck_log_pending_q) begin
        tck_owner_next = OWNER_LOG;
        tck_req_next.kind = tck_log_pop_q ? XFER_POP : XFER_NONE;
        tck_req_next.ctrl = tck_log_ctrl_q;
      end
    end
  end

  assign tck_issue = (tck_state_q == TCK_IDLE) && !tck_ack_sync && tck_sys_up_q;
  assign tck_complete = (tck_state_q == TCK_BUSY) && tck_ack_sync;
  assign tck_done = (tck_state_q == TCK_DONE);

  // handshake, tck side
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_state_q   <= TCK_SETTLE;
      tck_sys_req_q <= 1'b0;
      tck_owner_q   <= OWNER_REFRESH;
    end else begin
      unique case (tck_state_q)
        TCK_SETTLE: begin
          if (!tck_ack_sync) begin
            tck_state_q   <= TCK_FLUSH;
            tck_sys_req_q <= 1'b1;
          end
        end
        TCK_FLUSH: begin
          if (tck_ack_sync) begin
            tck_state_q   <= TCK_RELEASE;
            tck_sys_req_q <= 1'b0;
          end
        end
        TCK_RELEASE: begin
          if (!tck_ack_sync) begin
            tck_state_q <= TCK_IDLE;
          end
        end
        TCK_IDLE: begin
          if (tck_issue) begin
            tck_state_q   <= TCK_BUSY;
            tck_sys_req_q <= 1'b1;
            tck_owner_q   <= tck_owner_next;
          end
        end
        TCK_BUSY: begin
          if (tck_ack_sync) begin
            tck_state_q   <= TCK_DONE;
            tck_sys_req_q <= 1'b0;
          end
        end
        TCK_DONE: begin
          tck_state_q <= TCK_RELEASE;
        end
        default: begin
          tck_state_q   <= TCK_SETTLE;
          tck_sys_req_q <= 1'b0;
        end
      endcase
    end
  end

  // only the kind is reset by trst_n. the other request bits keep their value, so a
  // request cut by trst_n that the system side still takes is either performed as it was
  // or seen as XFER_NONE, and the flush after the reset changes no other bit. they are
  // cleared instead while the system side is in reset and no request is high.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_req_kind_q <= XFER_NONE;
    end else if (tck_issue) begin
      tck_req_kind_q <= tck_req_next.kind;
    end
  end

  always_ff @(posedge tck) begin
    if (!tck_sys_up_q && !tck_sys_req_q) begin
      tck_req_write_q <= 1'b0;
      tck_req_addr_q  <= '0;
      tck_req_wdata_q <= '0;
      tck_req_ctrl_q  <= '0;
    end else if (tck_issue) begin
      tck_req_write_q <= tck_req_next.write;
      tck_req_addr_q  <= tck_req_next.addr;
      tck_req_wdata_q <= tck_req_next.wdata;
      tck_req_ctrl_q  <= tck_req_next.ctrl;
    end
  end

  assign tck_sys_req_data = '{
          kind: tck_req_kind_q,
          write: tck_req_write_q,
          addr: tck_req_addr_q,
          wdata: tck_req_wdata_q,
          ctrl: tck_req_ctrl_q
      };

  // raw copy of the held response, one flop per bit. an rst_n edge at the completion
  // changes only the abort flag, so the copy is the response or the same one aborted.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_rsp_abort_q <= 1'b1;
    end else if (tck_complete) begin
      tck_rsp_abort_q <= sys_tck_abort_q;
    end
  end

  always_ff @(posedge tck) begin
    if (tck_complete) begin
      tck_rsp_q <= sys_tck_rsp_q;
    end
  end

  // responses, decoded from the copy in the cycle after the completion
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_snapshot_valid_q <= 1'b0;
      tck_snapshot_q <= '0;
      tck_head_valid_q <= 1'b0;
      tck_head_q <= '0;
      tck_head_ctrl_q <= '0;
    end else if (!tck_sys_up_q) begin
      tck_snapshot_valid_q <= 1'b0;
      tck_head_valid_q <= 1'b0;
    end else if (tck_done) begin
      tck_snapshot_valid_q <= 1'b1;
      tck_snapshot_q <= tck_rsp_q.snapshot;
      tck_head_valid_q <= tck_rsp_q.head_valid && !tck_rsp_abort_q;
      tck_head_q <= tck_rsp_q.head;
      tck_head_ctrl_q <= tck_rsp_q.ctrl;
    end
  end

  always_comb begin
    if (tck_rsp_abort_q) begin
      bridge_tdr_status = ACC_ABORTED;
    end else if (tck_rsp_q.error) begin
      bridge_tdr_status = ACC_ERROR;
    end else begin
      bridge_tdr_status = ACC_READY;
    end
  end

  // up only once a transfer has completed after either reset, so no access meets the settle wait
  assign bridge_tdr_sys_up = tck_sys_up_q && tck_snapshot_valid_q;
  assign bridge_tdr_reg_busy = tck_reg_pending_q
      || ((tck_state_q == TCK_BUSY || tck_done) && tck_owner_q == OWNER_REG);
  assign bridge_tdr_log_busy = tck_log_pending_q
      || ((tck_state_q == TCK_BUSY || tck_done) && tck_owner_q == OWNER_LOG);
  assign bridge_tdr_reg_done = tck_done && (tck_owner_q == OWNER_REG);
  assign bridge_tdr_log_done = tck_done && (tck_owner_q == OWNER_LOG);
  assign bridge_tdr_rdata = tck_rsp_abort_q ? '0 : tck_rsp_q.rdata;
  assign bridge_tdr_snapshot = tck_snapshot_q;
  assign bridge_tdr_snapshot_valid = tck_snapshot_valid_q;
  assign bridge_tdr_head_valid = tck_head_valid_q;
  assign bridge_tdr_head = tck_head_q;
  assign bridge_tdr_head_ctrl = tck_head_ctrl_q;

  // clk side

  logic sys_req_sync;
  gmb_sys_state_e sys_state_q;
  logic [WAIT_W-1:0] sys_wait_q;
  gmb_bridge_req_t sys_req_q;
  logic sys_error_q;
  logic [REG_DATA_W-1:0] sys_rdata_q;
  logic sys_sample;
  logic sys_take;

  gmb_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sys_req_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(tck_sys_req_q),
      .sync_out(sys_req_sync)
  );

  assign sys_take = (sys_state_q == SYS_IDLE) && sys_req_sync;
  assign sys_sample = (sys_wait_q == '0)
      && ((sys_state_q == SYS_SETTLE && sys_req_sync) || sys_state_q == SYS_SAMPLE);

  // after reset, let the request synchronizer fill, then answer a request still high aborted.
  // a taken request is decided from its registered copy in the next cycle, so trst_n cutting
  // the kind in the take edge reaches one flop per bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_state_q <= SYS_SETTLE;
      sys_wait_q <= WAIT_W'(SYNC_STAGES);
      sys_tck_ack_q <= 1'b0;
    end else begin
      unique case (sys_state_q)
        SYS_SETTLE: begin
          if (sys_wait_q != '0) begin
            sys_wait_q <= sys_wait_q - 1'b1;
          end else if (sys_req_sync) begin
            sys_state_q   <= SYS_ACK;
            sys_tck_ack_q <= 1'b1;
          end else begin
            sys_state_q <= SYS_IDLE;
          end
        end
        SYS_IDLE: begin
          if (sys_req_sync) begin
            sys_state_q <= SYS_DECIDE;
            sys_wait_q  <= '0;
          end
        end
        SYS_DECIDE: begin
          sys_state_q <= (sys_req_q.kind == XFER_NONE) ? SYS_SAMPLE : SYS_ISSUE;
        end
        SYS_ISSUE: begin
          if (regs_bridge_ready) begin
            sys_state_q <= SYS_RESPONSE;
          end
        end
        SYS_RESPONSE: begin
          if (regs_bridge_rsp_valid) begin
            sys_state_q <= SYS_SAMPLE;
            sys_wait_q  <= WAIT_W'(SAMPLE_WAIT - 1);
          end
        end
        SYS_SAMPLE: begin
          if (sys_wait_q != '0) begin
            sys_wait_q <= sys_wait_q - 1'b1;
          end else begin
            sys_state_q   <= SYS_ACK;
            sys_tck_ack_q <= 1'b1;
          end
        end
        SYS_ACK: begin
          if (!sys_req_sync) begin
            sys_state_q   <= SYS_IDLE;
            sys_tck_ack_q <= 1'b0;
          end
        end
        default: begin
          sys_state_q <= SYS_SETTLE;
          sys_wait_q <= WAIT_W'(SYNC_STAGES);
          sys_tck_ack_q <= 1'b0;
        end
      endcase
    end
  end

  // the request copy is the only flop that samples the request bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_req_q   <= '0;
      sys_error_q <= 1'b0;
      sys_rdata_q <= '0;
    end else if (sys_take) begin
      sys_req_q   <= tck_sys_req_data;
      sys_error_q <= 1'b0;
      sys_rdata_q <= '0;
    end else if (sys_state_q == SYS_RESPONSE && regs_bridge_rsp_valid) begin
      sys_error_q <= regs_bridge_rsp_error;
      sys_rdata_q <= regs_bridge_rsp_rdata;
    end
  end

  // held response. only the abort flag is reset, so an rst_n edge changes one bit of what
  // the tck side samples, and a transfer that the tck side completes while this side is in
  // reset ends aborted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_tck_abort_q <= 1'b1;
    end else if (sys_sample) begin
      sys_tck_abort_q <= (sys_state_q == SYS_SETTLE);
    end
  end

  always_ff @(posedge clk) begin
    if (sys_sample) begin
      sys_tck_rsp_q.error <= sys_error_q;
      sys_tck_rsp_q.rdata <= sys_rdata_q;
      sys_tck_rsp_q.snapshot <= access_bridge_snapshot;
      sys_tck_rsp_q.head_valid <= access_bridge_log_valid;
      sys_tck_rsp_q.head <= access_bridge_log_valid ? access_bridge_log_entry : '0;
      sys_tck_rsp_q.ctrl <= sys_req_q.ctrl;
    end
  end

  assign bridge_regs_valid = (sys_state_q == SYS_ISSUE);
  assign bridge_regs_write = sys_req_q.write;
  assign bridge_regs_addr = sys_req_q.addr;
  assign bridge_regs_wdata = sys_req_q.wdata;
  assign bridge_regs_log_pop = (sys_req_q.kind == XFER_POP);
  assign bridge_regs_log_ctrl = sys_req_q.ctrl;
  assign bridge_access_log_ctrl = sys_req_q.ctrl;

endmodule
