module gmb_tb_layout_link
  import gmb_pkg::*;
  import gmb_tb_pkg::FAULT_IDX_W;
  import gmb_tb_pkg::gmb_fault_t;
#(
    parameter int unsigned WORDS = 256,
    parameter int unsigned BITS  = 32,
    parameter int unsigned PORTS = 1
) (
    output logic check_en,
    output logic fault_we,
    output logic [FAULT_IDX_W-1:0] fault_index,
    output gmb_fault_t fault_data,
    output logic bd_we,
    output logic bd_fill,
    output logic bd_clear,
    output logic [ADDR_W-1:0] bd_addr,
    output logic [DATA_W-1:0] bd_wdata,
    input logic [DATA_W-1:0] bd_rdata
);

  localparam int unsigned NUM_MACROS = gmb_table_layout_pkg::NUM_MACROS;
  localparam gmb_macro_cfg_t [NUM_MACROS-1:0] MACRO_CFG = gmb_table_layout_pkg::MACRO_CFG;

  // The model stands for the one table entry of its ports whose data and spare bits fill
  // exactly its width and whose words and spare rows fit in its depth. -1 is no entry, -2
  // several.
  function automatic int entry_of_size();
    int entry;
    entry = -1;
    for (int m = 0; m < int'(NUM_MACROS); m++) begin
      if (int'(MACRO_CFG[m].ports) == int'(PORTS) &&
          int'(MACRO_CFG[m].width) + int'(MACRO_CFG[m].spare_cols) == int'(BITS) &&
          int'(MACRO_CFG[m].depth) + (int'(MACRO_CFG[m].spare_rows) << MACRO_CFG[m].col_mux_log2)
          <= int'(WORDS)) begin
        entry = (entry == -1) ? m : -2;
      end
    end
    return entry;
  endfunction

  localparam int MACRO = entry_of_size();

  if (MACRO < 0) begin : g_no_entry
    $error(
        "%m: no single entry of the layout table fits a %0d x %0d macro of %0d ports",
        WORDS,
        BITS,
        PORTS
    );
  end else begin : g_entry
    logic selected_fault;
    logic selected_bd;

    assign selected_fault = gmb_tb_layout.tb_fault_macro == MACRO_IDX_W'(MACRO);
    assign selected_bd = gmb_tb_layout.tb_bd_macro == MACRO_IDX_W'(MACRO);

    assign check_en = gmb_tb_layout.tb_check_en;
    assign fault_we = gmb_tb_layout.tb_fault_we && selected_fault;
    assign fault_index = gmb_tb_layout.tb_fault_index;
    assign fault_data = gmb_tb_layout.tb_fault;
    assign bd_we = gmb_tb_layout.tb_bd_we && selected_bd;
    assign bd_fill = gmb_tb_layout.tb_bd_fill && selected_bd;
    assign bd_clear = gmb_tb_layout.tb_bd_clear && selected_bd;
    assign bd_addr = gmb_tb_layout.tb_bd_addr;
    assign bd_wdata = gmb_tb_layout.tb_bd_wdata;
    assign gmb_tb_layout.bd_rdata[MACRO] = bd_rdata;
  end

endmodule

bind gmb_fakeram gmb_tb_layout_link #(
    .WORDS(WORDS),
    .BITS (BITS)
) u_layout_link (
    .check_en(check_en),
    .fault_we(fault_we),
    .fault_index(fault_index),
    .fault_data(fault_data),
    .bd_we(bd_we),
    .bd_fill(bd_fill),
    .bd_clear(bd_clear),
    .bd_addr(bd_addr),
    .bd_wdata(bd_wdata),
    .bd_rdata(bd_rdata)
);

bind gmb_fakeregfile gmb_tb_layout_link #(
    .WORDS(WORDS),
    .BITS (BITS),
    .PORTS(2)
) u_layout_link (
    .check_en(check_en),
    .fault_we(fault_we),
    .fault_index(fault_index),
    .fault_data(fault_data),
    .bd_we(bd_we),
    .bd_fill(bd_fill),
    .bd_clear(bd_clear),
    .bd_addr(bd_addr),
    .bd_wdata(bd_wdata),
    .bd_rdata(bd_rdata)
);
