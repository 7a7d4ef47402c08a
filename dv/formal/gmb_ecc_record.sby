[tasks]
prove_m2 prove m2
prove_m4 prove m4
prove_m2_any prove m2_any
cover_m2 cover m2
cover_m2_any cover m2_any

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
m2: read_slang -G NUM_MACROS=2 --top gmb_ecc_record_fv gmb_pkg.sv gmb_ecc_record.sv gmb_reset_fv.sv gmb_ecc_record_fv.sv
m4: read_slang -G NUM_MACROS=4 --top gmb_ecc_record_fv gmb_pkg.sv gmb_ecc_record.sv gmb_reset_fv.sv gmb_ecc_record_fv.sv
m2_any: read_slang -G NUM_MACROS=2 -G ANY_START=1 --top gmb_ecc_record_fv gmb_pkg.sv gmb_ecc_record.sv gmb_reset_fv.sv gmb_ecc_record_fv.sv
prep -top gmb_ecc_record_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_ecc_record.sv
gmb_reset_fv.sv
gmb_ecc_record_fv.sv
