+incdir+dv/tb
dv/tb/gmb_tb_pkg.sv
dv/tb/gmb_tb_cover_pkg.sv
dv/tb/gmb_sram_model.sv
dv/tb/gmb_efuse_model.sv
dv/tb/gmb_tb_clock.sv
dv/tb/gmb_sram_harness.sv
dv/tb/gmb_tb_prod.sv
dv/tb/gmb_tb_cover_wrap.sv
dv/tb/gmb_tb_cover_top.sv
dv/tb/gmb_tb_cover_sched.sv
dv/tb/gmb_tb_cover_online.sv
dv/tb/gmb_tb_cover_log.sv
dv/tb/gmb_tb_cover_ecc_wrap.sv
dv/tb/gmb_tb_cover_ecc_record.sv
dv/tb/gmb_tb_cover_ecc.sv
dv/tb/gmb_tb_cover_bind.sv
dv/tb/gmb_tb_cover_bind_prod.sv
