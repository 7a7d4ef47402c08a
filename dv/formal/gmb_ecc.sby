[tasks]
prove_d8 prove d8
prove_d32 prove d32
prove_d64 prove d64
cover_d8 cover d8

[options]
prove: mode prove
cover: mode cover
cover: depth 1

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d8: read_slang -G DATA_BITS=8 --top gmb_ecc_fv gmb_pkg.sv gmb_ecc_enc.sv gmb_ecc_dec.sv gmb_ecc_fv.sv
d32: read_slang -G DATA_BITS=32 --top gmb_ecc_fv gmb_pkg.sv gmb_ecc_enc.sv gmb_ecc_dec.sv gmb_ecc_fv.sv
d64: read_slang -G DATA_BITS=64 --top gmb_ecc_fv gmb_pkg.sv gmb_ecc_enc.sv gmb_ecc_dec.sv gmb_ecc_fv.sv
prep -top gmb_ecc_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_ecc_enc.sv
../../rtl/gmb_ecc_dec.sv
gmb_ecc_fv.sv
