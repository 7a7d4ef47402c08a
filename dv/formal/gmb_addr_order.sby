[tasks]
prove_6x2 prove rows6
prove_12x4 prove rows12
cover_6x2 cover rows6
cover_12x4 cover rows12

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
rows6: read_slang -G GEOMETRY=0 --top gmb_addr_order_fv gmb_pkg.sv gmb_chk_pkg.sv gmb_addr_gen.sv gmb_reset_fv.sv gmb_addr_order_fv.sv
rows12: read_slang -G GEOMETRY=1 --top gmb_addr_order_fv gmb_pkg.sv gmb_chk_pkg.sv gmb_addr_gen.sv gmb_reset_fv.sv gmb_addr_order_fv.sv
prep -top gmb_addr_order_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_chk_pkg.sv
../../rtl/gmb_addr_gen.sv
gmb_reset_fv.sv
gmb_addr_order_fv.sv
