dv/tb/gmb_tb_pkg.sv
dv/tb/gmb_sram_model.sv
dv/tb/gmb_efuse_model.sv
dv/tb/gmb_tb_clock.sv
dv/tb/gmb_sram_harness.sv
dv/tb/gmb_tb_prod.sv
