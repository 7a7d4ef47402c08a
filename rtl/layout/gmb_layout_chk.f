-f rtl/gmb_chk.f
rtl/layout/gmb_repair_shell_chk.sv
