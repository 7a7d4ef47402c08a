[tasks]
prove_link0 prove link0
prove_link1 prove link1
prove_link3 prove link3
prove_full_log_link0 prove full_log0
prove_full_log_link3 prove full_log3
prove_ecc_link1 prove ecc1
cover_link1 cover link1
cover_link3 cover link3

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
link0: read_slang -G LINK_STAGES=0 --top gmb_fail_fifo_fv gmb_pkg.sv gmb_fail_fifo.sv gmb_reset_fv.sv gmb_fail_fifo_fv.sv
full_log0: read_slang -G LINK_STAGES=0 -G FULL_LOG=1 --top gmb_fail_fifo_fv gmb_pkg.sv gmb_fail_fifo.sv gmb_reset_fv.sv gmb_fail_fifo_fv.sv
link1: read_slang -G LINK_STAGES=1 --top gmb_fail_fifo_fv gmb_pkg.sv gmb_fail_fifo.sv gmb_reset_fv.sv gmb_fail_fifo_fv.sv
link3: read_slang -G LINK_STAGES=3 --top gmb_fail_fifo_fv gmb_pkg.sv gmb_fail_fifo.sv gmb_reset_fv.sv gmb_fail_fifo_fv.sv
full_log3: read_slang -G LINK_STAGES=3 -G FULL_LOG=1 --top gmb_fail_fifo_fv gmb_pkg.sv gmb_fail_fifo.sv gmb_reset_fv.sv gmb_fail_fifo_fv.sv
ecc1: read_slang -G LINK_STAGES=1 -G ECC=1 --top gmb_fail_fifo_fv gmb_pkg.sv gmb_fail_fifo.sv gmb_reset_fv.sv gmb_fail_fifo_fv.sv
prep -top gmb_fail_fifo_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_fail_fifo.sv
gmb_reset_fv.sv
gmb_fail_fifo_fv.sv
