-f rtl/gmb_top_safety.f
rtl/cfg/gmb_table_layout_pkg.sv
rtl/layout/gmb_repair_shell.sv
rtl/layout/gmb_top_layout.sv
