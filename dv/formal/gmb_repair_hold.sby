[tasks]
prove_r1c1 prove r1c1
prove_r2c0 prove r2c0
cover_r1c1 cover r1c1

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
r1c1: read_slang -G ROWS=1 -G COLS=1 --top gmb_repair_hold_fv gmb_pkg.sv gmb_repair_seg.sv gmb_reset_fv.sv gmb_repair_hold_fv.sv
r2c0: read_slang -G ROWS=2 -G COLS=0 --top gmb_repair_hold_fv gmb_pkg.sv gmb_repair_seg.sv gmb_reset_fv.sv gmb_repair_hold_fv.sv
prep -top gmb_repair_hold_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_repair_seg.sv
gmb_reset_fv.sv
gmb_repair_hold_fv.sv
