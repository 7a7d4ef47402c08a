// verilog_syntax: parse-as-module-body
logic check_en;
logic fault_we;
logic [FAULT_IDX_W-1:0] fault_index;
gmb_fault_t fault_data;
logic bd_we;
logic bd_fill;
logic bd_clear;
logic [ADDR_W-1:0] bd_addr;
logic [DATA_W-1:0] bd_wdata;
logic [DATA_W-1:0] bd_rdata;
