+incdir+dv/tb
+incdir+dv/tb/fakeram
dv/tb/gmb_tb_pkg.sv
dv/tb/gmb_sram_model.sv
dv/tb/fakeram/gmb_fakeram.sv
dv/tb/fakeram/gmb_fakeregfile.sv
dv/tb/fakeram/fakeram7_256x32.sv
dv/tb/fakeram/fakeram7_256x34.sv
dv/tb/fakeram/fakeram7_2048x39.sv
dv/tb/fakeram/fakeram7_128x64.sv
dv/tb/fakeram/fakeregfile_128x64.sv
dv/tb/fakeram/fakeregfile_64x64.sv
dv/tb/gmb_efuse_model.sv
dv/tb/gmb_tb_clock.sv
dv/tb/gmb_tb_apb_chk.sv
dv/tb/gmb_tb_layout.sv
dv/tb/gmb_tb_layout_link.sv
