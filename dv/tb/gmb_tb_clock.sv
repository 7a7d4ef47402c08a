module gmb_tb_clock (
    output logic clock
);

  timeunit 1ps; timeprecision 1ps;

  // run from dv/env/clocks.py: a write to epoch starts the clock low with the given times,
  // or stops it at its level when run is clear
  int unsigned low_ps  /* verilator public_flat_rw */;
  int unsigned high_ps  /* verilator public_flat_rw */;
  bit run  /* verilator public_flat_rw */;
  int unsigned epoch  /* verilator public_flat_rw */;

  initial begin
    forever begin
      fork
        if (run) begin
          clock = 1'b0;
          forever begin
            #(low_ps) clock = 1'b1;
            #(high_ps) clock = 1'b0;
          end
        end
      join_none
      @(epoch);
      disable fork;
    end
  end

endmodule
