[tasks]
prove_1p prove p1
prove_2p prove p2
cover_1p cover p1

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
p1: read_slang --top gmb_collar_code_fv gmb_pkg.sv gmb_ecc_enc.sv gmb_ecc_dec.sv gmb_collar.sv gmb_reset_fv.sv gmb_collar_code_fv.sv
p2: read_slang -G TWO_PORT=1 --top gmb_collar_code_fv gmb_pkg.sv gmb_ecc_enc.sv gmb_ecc_dec.sv gmb_collar.sv gmb_reset_fv.sv gmb_collar_code_fv.sv
prep -top gmb_collar_code_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_ecc_enc.sv
../../rtl/gmb_ecc_dec.sv
../../rtl/gmb_collar.sv
gmb_reset_fv.sv
gmb_collar_code_fv.sv
