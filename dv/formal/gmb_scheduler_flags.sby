[tasks]
prove_3x2_link0 prove small m3_link0
prove_3x2_link1 prove small m3_link1
prove_3x2_link3 prove small m3_link3
prove_16x3_link3 prove large m16_link3
cover_3x2_link1 cover m3_link1
cover_3x2_link3 cover m3_link3

[options]
prove: mode prove
small: depth 20
large: depth 10
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
m3_link0: read_slang -G LINK_STAGES=0 --top gmb_scheduler_flags_fv gmb_pkg.sv gmb_scheduler.sv gmb_reset_fv.sv gmb_scheduler_flags_fv.sv
m3_link1: read_slang -G LINK_STAGES=1 --top gmb_scheduler_flags_fv gmb_pkg.sv gmb_scheduler.sv gmb_reset_fv.sv gmb_scheduler_flags_fv.sv
m3_link3: read_slang -G LINK_STAGES=3 --top gmb_scheduler_flags_fv gmb_pkg.sv gmb_scheduler.sv gmb_reset_fv.sv gmb_scheduler_flags_fv.sv
m16_link3: read_slang -G NUM_MACROS=16 -G NUM_CTRLS=3 -G LINK_STAGES=3 --top gmb_scheduler_flags_fv gmb_pkg.sv gmb_scheduler.sv gmb_reset_fv.sv gmb_scheduler_flags_fv.sv
prep -top gmb_scheduler_flags_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_scheduler.sv
gmb_reset_fv.sv
gmb_scheduler_flags_fv.sv
