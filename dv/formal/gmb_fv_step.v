// helpers on the global step of a multiclock proof, read with read_verilog -formal, because
// read_slang takes no global clock. the free constant has neither reset nor initial value.

module gmb_fv_past (
    input  d,
    output reg q
);
  always @($global_clock) q <= d;
endmodule

module gmb_fv_first (
    output reg q
);
  initial q = 1'b1;
  always @($global_clock) q <= 1'b0;
endmodule

module gmb_fv_const (
    output reg q
);
  always @($global_clock) q <= q;
endmodule
