gmb_pkg.sv
gmb_bira_encode.sv
gmb_bira_queue.sv
gmb_bira_loop.sv
gmb_bira_search.sv
gmb_bira.sv
gmb_reset_fv.sv
gmb_bira_queue_fv.sv
