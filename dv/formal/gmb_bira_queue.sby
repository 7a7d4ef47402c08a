[tasks]
prove_r0c0 prove r0c0
prove_r0c1 prove r0c1
prove_r0c2 prove r0c2
prove_r1c0 prove r1c0
prove_r1c1 prove r1c1
prove_r1c2 prove r1c2
prove_r2c0 prove r2c0
prove_r2c1 prove r2c1
prove_r2c2 prove r2c2
cover_r2c2 cover r2c2

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
r0c0: read_slang -G SPARE_ROWS=0 -G SPARE_COLS=0 --top gmb_bira_queue_fv -f bira_files.f
r0c1: read_slang -G SPARE_ROWS=0 -G SPARE_COLS=1 --top gmb_bira_queue_fv -f bira_files.f
r0c2: read_slang -G SPARE_ROWS=0 -G SPARE_COLS=2 --top gmb_bira_queue_fv -f bira_files.f
r1c0: read_slang -G SPARE_ROWS=1 -G SPARE_COLS=0 --top gmb_bira_queue_fv -f bira_files.f
r1c1: read_slang -G SPARE_ROWS=1 -G SPARE_COLS=1 --top gmb_bira_queue_fv -f bira_files.f
r1c2: read_slang -G SPARE_ROWS=1 -G SPARE_COLS=2 --top gmb_bira_queue_fv -f bira_files.f
r2c0: read_slang -G SPARE_ROWS=2 -G SPARE_COLS=0 --top gmb_bira_queue_fv -f bira_files.f
r2c1: read_slang -G SPARE_ROWS=2 -G SPARE_COLS=1 --top gmb_bira_queue_fv -f bira_files.f
r2c2: read_slang -G SPARE_ROWS=2 -G SPARE_COLS=2 --top gmb_bira_queue_fv -f bira_files.f
prep -top gmb_bira_queue_fv

[files]
../../rtl/gmb_pkg.sv
../../rtl/gmb_bira.sv
../../rtl/gmb_bira_encode.sv
../../rtl/gmb_bira_queue.sv
../../rtl/gmb_bira_loop.sv
../../rtl/gmb_bira_search.sv
gmb_reset_fv.sv
gmb_bira_queue_fv.sv
bira_files.f
