[tasks]
bmc_4x1 bmc rows4
bmc_6x2 bmc rows6
bmc_3x4 bmc rows3
bmc_6x2_single bmc single
cover_4x1 cover rows4
cover_6x2 cover rows6
cover_3x4 cover rows3
cover_6x2_single cover single

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
rows4: read_slang -G GEOMETRY=0 --top gmb_cread_order_fv gmb_pkg.sv gmb_chk_pkg.sv gmb_fv_pkg.sv gmb_addr_gen.sv gmb_sequencer.sv gmb_issue.sv gmb_reset_fv.sv gmb_cread_order_fv.sv
rows6: read_slang -G GEOMETRY=1 --top gmb_cread_order_fv gmb_pkg.sv gmb_chk_pkg.sv gmb_fv_pkg.sv gmb_addr_gen.sv gmb_sequencer.sv gmb_issue.sv gmb_reset_fv.sv gmb_cread_order_fv.sv
rows3: read_slang -G GEOMETRY=2 --top gmb_cread_order_fv gmb_pkg.sv gmb_chk_pkg.sv gmb_fv_pkg.sv gmb_addr_gen.sv gmb_sequencer.sv gmb_issue.sv gmb_reset_fv.sv gmb_cread_order_fv.sv
single: read_slang -G GEOMETRY=3 --top gmb_cread_order_fv gmb_pkg.sv gmb_chk_pkg.sv gmb_fv_pkg.sv gmb_addr_gen.sv gmb_sequencer.sv gmb_issue.sv gmb_reset_fv.sv gmb_cread_order_fv.sv
prep -top gmb_cread_order_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_chk_pkg.sv
gmb_fv_pkg.sv
../../rtl/gmb_addr_gen.sv
../../rtl/gmb_sequencer.sv
../../rtl/gmb_issue.sv
gmb_reset_fv.sv
gmb_cread_order_fv.sv
