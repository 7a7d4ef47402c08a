[tasks]
prove_safety prove safety
prove_prod prove prod
cover_safety cover safety
cover_prod cover prod
prove_safety_2p prove safety_2p
prove_prod_2p prove prod_2p
cover_safety_2p cover safety_2p
prove_safety_ecc prove safety_ecc
prove_prod_2p_ecc prove prod_2p_ecc
cover_safety_ecc cover safety_ecc

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
safety: read_slang -G SAFETY=1 --top gmb_collar_fv gmb_pkg.sv gmb_collar.sv gmb_reset_fv.sv gmb_collar_fv.sv
prod: read_slang -G SAFETY=0 --top gmb_collar_fv gmb_pkg.sv gmb_collar.sv gmb_reset_fv.sv gmb_collar_fv.sv
safety_2p: read_slang -G SAFETY=1 -G TWO_PORT=1 --top gmb_collar_fv gmb_pkg.sv gmb_collar.sv gmb_reset_fv.sv gmb_collar_fv.sv
prod_2p: read_slang -G SAFETY=0 -G TWO_PORT=1 --top gmb_collar_fv gmb_pkg.sv gmb_collar.sv gmb_reset_fv.sv gmb_collar_fv.sv
safety_ecc: read_slang -G SAFETY=1 -G ECC=1 --top gmb_collar_fv gmb_pkg.sv gmb_ecc_enc.sv gmb_ecc_dec.sv gmb_collar.sv gmb_reset_fv.sv gmb_collar_fv.sv
prod_2p_ecc: read_slang -G SAFETY=0 -G TWO_PORT=1 -G ECC=1 --top gmb_collar_fv gmb_pkg.sv gmb_ecc_enc.sv gmb_ecc_dec.sv gmb_collar.sv gmb_reset_fv.sv gmb_collar_fv.sv
prep -top gmb_collar_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_ecc_enc.sv
../../rtl/gmb_ecc_dec.sv
../../rtl/gmb_collar.sv
gmb_reset_fv.sv
gmb_collar_fv.sv
