[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 60
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal gmb_fv_step.v
read_slang --top gmb_tck_bridge_fv gmb_pkg.sv gmb_sync.sv gmb_reset_sync.sv gmb_tck_bridge.sv gmb_tck_bridge_fv.sv
prep -top gmb_tck_bridge_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_sync.sv
../../rtl/gmb_reset_sync.sv
../../rtl/gmb_tck_bridge.sv
gmb_fv_step.v
gmb_tck_bridge_fv.sv
