module gmb_tap
  import gmb_pkg::*;
(
    input logic tck,
    input logic trst_n,
    input logic tms,
    input logic tdi,
    input logic tdr_tap_tdo,
    output logic tdo,
    output logic tdo_en,
    output logic [IR_W-1:0] tap_tdr_ir,
    output logic tap_tdr_reset,
    output logic tap_tdr_capture,
    output logic tap_tdr_shift,
    output logic tap_tdr_update
);

  typedef enum logic [3:0] {
    TAP_RESET      = 4'h0,
    TAP_IDLE       = 4'h1,
    TAP_SELECT_DR  = 4'h2,
    TAP_CAPTURE_DR = 4'h3,
    TAP_SHIFT_DR   = 4'h4,
    TAP_EXIT1_DR   = 4'h5,
    TAP_PAUSE_DR   = 4'h6,
    TAP_EXIT2_DR   = 4'h7,
    TAP_UPDATE_DR  = 4'h8,
    TAP_SELECT_IR  = 4'h9,
    TAP_CAPTURE_IR = 4'hA,
    TAP_SHIFT_IR   = 4'hB,
    TAP_EXIT1_IR   = 4'hC,
    TAP_PAUSE_IR   = 4'hD,
    TAP_EXIT2_IR   = 4'hE,
    TAP_UPDATE_IR  = 4'hF
  } gmb_tap_state_e;

  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;

  gmb_tap_state_e state_q;
  gmb_tap_state_e state_d;
  logic [IR_W-1:0] ir_shift_q;
  logic [IR_W-1:0] ir_q;

  // controller
  always_comb begin
    unique case (state_q)
      TAP_RESET:      state_d = tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       state_d = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  state_d = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_d = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_d = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_d = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_d = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  state_d = tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_d = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_d = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_d = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_d = tms ? TAP_SELECT_DR : TAP_IDLE;
      default:        state_d = TAP_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state_q <= TAP_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  // instruction register
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_shift_q <= IR_CAPTURE;
    end else if (state_q == TAP_CAPTURE_IR) begin
      ir_shift_q <= IR_CAPTURE;
    end else if (state_q == TAP_SHIFT_IR) begin
      ir_shift_q <= {tdi, ir_shift_q[IR_W-1:1]};
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_q <= IR_IDCODE;
    end else if (state_q == TAP_RESET) begin
      ir_q <= IR_IDCODE;
    end else if (state_q == TAP_UPDATE_IR) begin
      ir_q <= ir_shift_q;
    end
  end

  assign tap_tdr_ir = ir_q;
  assign tap_tdr_reset = (state_q == TAP_RESET);
  assign tap_tdr_capture = (state_q == TAP_CAPTURE_DR);
  assign tap_tdr_shift = (state_q == TAP_SHIFT_DR);
  assign tap_tdr_update = (state_q == TAP_UPDATE_DR);

  // output on the falling edge
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      tdo <= (state_q == TAP_SHIFT_IR) ? ir_shift_q[0] : tdr_tap_tdo;
      tdo_en <= (state_q == TAP_SHIFT_IR) || (state_q == TAP_SHIFT_DR);
    end
  end

endmodule
