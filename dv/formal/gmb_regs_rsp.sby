[tasks]
prove_safety prove safety
prove_safety_small prove safety_small
prove_prod prove prod
cover_safety cover safety

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
safety: read_slang --top gmb_regs_rsp_fv gmb_pkg.sv gmb_table_full_pkg.sv gmb_regs_pkg.sv gmb_regs_stage.sv gmb_regs_run.sv gmb_regs_log.sv gmb_regs_safety.sv gmb_regs.sv gmb_regs_rsp_model.sv gmb_reset_fv.sv gmb_regs_rsp_fv.sv
safety_small: read_slang -G NUM_MACROS=3 -G NUM_CTRLS=2 -G LOG_DEPTH=4 --top gmb_regs_rsp_fv gmb_pkg.sv gmb_table_full_pkg.sv gmb_regs_pkg.sv gmb_regs_stage.sv gmb_regs_run.sv gmb_regs_log.sv gmb_regs_safety.sv gmb_regs.sv gmb_regs_rsp_model.sv gmb_reset_fv.sv gmb_regs_rsp_fv.sv
prod: read_slang -G SAFETY=0 --top gmb_regs_rsp_fv gmb_pkg.sv gmb_table_full_pkg.sv gmb_regs_pkg.sv gmb_regs_stage.sv gmb_regs_run.sv gmb_regs_log.sv gmb_regs_safety.sv gmb_regs.sv gmb_regs_rsp_model.sv gmb_reset_fv.sv gmb_regs_rsp_fv.sv
prep -top gmb_regs_rsp_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/cfg/gmb_table_full_pkg.sv
../../rtl/gmb_regs_pkg.sv
../../rtl/gmb_regs_stage.sv
../../rtl/gmb_regs_run.sv
../../rtl/gmb_regs_log.sv
../../rtl/gmb_regs_safety.sv
../../rtl/gmb_regs.sv
gmb_regs_rsp_model.sv
gmb_reset_fv.sv
gmb_regs_rsp_fv.sv
