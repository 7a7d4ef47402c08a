[tasks]
prove_4x1 prove rows4
prove_6x2 prove rows6
prove_3x4 prove rows3
cover_4x1 cover rows4
cover_6x2 cover rows6
cover_3x4 cover rows3

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
rows4: read_slang -G GEOMETRY=0 --top gmb_cread_next_fv gmb_pkg.sv gmb_chk_pkg.sv gmb_fv_pkg.sv gmb_addr_gen.sv gmb_reset_fv.sv gmb_cread_next_fv.sv
rows6: read_slang -G GEOMETRY=1 --top gmb_cread_next_fv gmb_pkg.sv gmb_chk_pkg.sv gmb_fv_pkg.sv gmb_addr_gen.sv gmb_reset_fv.sv gmb_cread_next_fv.sv
rows3: read_slang -G GEOMETRY=2 --top gmb_cread_next_fv gmb_pkg.sv gmb_chk_pkg.sv gmb_fv_pkg.sv gmb_addr_gen.sv gmb_reset_fv.sv gmb_cread_next_fv.sv
prep -top gmb_cread_next_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_chk_pkg.sv
gmb_fv_pkg.sv
../../rtl/gmb_addr_gen.sv
gmb_reset_fv.sv
gmb_cread_next_fv.sv
