// build settings of the benches that the simulator's command line can override
`ifndef GMB_LINK_STAGES
`define GMB_LINK_STAGES 1
`endif
`ifndef GMB_LOG_DEPTH
`define GMB_LOG_DEPTH 64
`endif
`ifndef GMB_FUSE_DELAY_MAX
`define GMB_FUSE_DELAY_MAX 4
`endif
`ifndef GMB_FUSE_SEED
`define GMB_FUSE_SEED 1
`endif
