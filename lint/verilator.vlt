`verilator_config

// the package is shared by every unit, the testbench and the C header, so one build reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/gmb_pkg.sv"

// the table lookups take the whole macro configuration and read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/gmb_pkg.sv" -match "Bits of function variable are not used: 'cfg'*"

// the last stage of the reset synchronizer is the asynchronous reset of the registers it serves
lint_off -rule SYNCASYNCNET -file "*rtl/gmb_reset_sync.sv" -match "*release_q*"

// the platform's macros are black boxes to lint: port lists only, with nothing behind them
lint_off -rule DECLFILENAME -file "*lint/fakeram7_blackbox.sv"
lint_off -rule UNUSEDSIGNAL -file "*lint/fakeram7_blackbox.sv"
lint_off -rule UNDRIVEN -file "*lint/fakeram7_blackbox.sv"
