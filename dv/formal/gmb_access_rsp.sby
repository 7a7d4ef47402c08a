[tasks]
prove_safety prove
cover_safety cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --blackboxed-module gmb_tap --blackboxed-module gmb_tdr_shift --blackboxed-module gmb_tdr_reg_access --blackboxed-module gmb_tdr_log --blackboxed-module gmb_tck_bridge --top gmb_access_rsp_fv gmb_pkg.sv gmb_table_full_pkg.sv gmb_tap.sv gmb_tdr_shift.sv gmb_tdr_reg_access.sv gmb_tdr_log.sv gmb_sync.sv gmb_reset_sync.sv gmb_tck_bridge.sv gmb_regs_pkg.sv gmb_regs_stage.sv gmb_regs_run.sv gmb_regs_log.sv gmb_regs_safety.sv gmb_regs.sv gmb_apb.sv gmb_access.sv gmb_regs_rsp_model.sv gmb_reset_fv.sv gmb_access_rsp_fv.sv
hierarchy -top gmb_access_rsp_fv
cutpoint -blackbox
prep -top gmb_access_rsp_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/cfg/gmb_table_full_pkg.sv
../../rtl/gmb_tap.sv
../../rtl/gmb_tdr_shift.sv
../../rtl/gmb_tdr_reg_access.sv
../../rtl/gmb_tdr_log.sv
../../rtl/gmb_sync.sv
../../rtl/gmb_reset_sync.sv
../../rtl/gmb_tck_bridge.sv
../../rtl/gmb_regs_pkg.sv
../../rtl/gmb_regs_stage.sv
../../rtl/gmb_regs_run.sv
../../rtl/gmb_regs_log.sv
../../rtl/gmb_regs_safety.sv
../../rtl/gmb_regs.sv
../../rtl/gmb_apb.sv
../../rtl/gmb_access.sv
gmb_regs_rsp_model.sv
gmb_reset_fv.sv
gmb_access_rsp_fv.sv
