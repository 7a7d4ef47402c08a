module gmb_tdr_shift #(
    parameter int unsigned WIDTH = 1
) (
    input logic tck,
    input logic trst_n,
    input logic tap_tdr_reset,
    input logic tap_tdr_capture,
    input logic tap_tdr_shift,
    input logic tdr_select,
    input logic tdi,
    input logic [WIDTH-1:0] tdr_capture_value,
    output logic [WIDTH-1:0] tdr_shift_value,
    output logic tdr_tdo
);

  logic [WIDTH-1:0] shift_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      shift_q <= '0;
    end else if (tap_tdr_reset) begin
      shift_q <= '0;
    end else if (tdr_select && tap_tdr_capture) begin
      shift_q <= tdr_capture_value;
    end else if (tdr_select && tap_tdr_shift) begin
      shift_q <= WIDTH'({tdi, shift_q} >> 1);
    end
  end

  assign tdr_shift_value = shift_q;
  assign tdr_tdo = shift_q[0];

endmodule
