-f rtl/gmb_chk.f
rtl/layout/gmb_repair_shell_chk.sv
rtl/layout/gmb_repair_shell_2p_chk.sv
rtl/layout/gmb_repair_col_chk.sv
