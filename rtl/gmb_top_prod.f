rtl/gmb_pkg.sv
rtl/cfg/gmb_table_full_pkg.sv
rtl/gmb_pipe.sv
rtl/gmb_sync.sv
rtl/gmb_reset_sync.sv
rtl/gmb_hub.sv
rtl/gmb_mem_wrap.sv
rtl/gmb_top_prod.sv
