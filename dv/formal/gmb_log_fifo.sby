[tasks]
prove_depth4 prove depth4
prove_depth5 prove depth5
cover_depth4 cover depth4

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
depth4: read_slang -G LOG_DEPTH=4 --top gmb_log_fifo_fv gmb_pkg.sv gmb_ram_2p.sv gmb_log_fifo.sv gmb_reset_fv.sv gmb_log_fifo_fv.sv
depth5: read_slang -G LOG_DEPTH=5 --top gmb_log_fifo_fv gmb_pkg.sv gmb_ram_2p.sv gmb_log_fifo.sv gmb_reset_fv.sv gmb_log_fifo_fv.sv
prep -top gmb_log_fifo_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_ram_2p.sv
../../rtl/gmb_log_fifo.sv
gmb_reset_fv.sv
gmb_log_fifo_fv.sv
