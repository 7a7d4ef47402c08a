module gmb_algo_store
  import gmb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic access_store_write,
    input logic [PROG_IDX_W-1:0] access_store_write_index,
    input logic [PROG_WORD_W-1:0] access_store_write_data,
    input logic [PROG_IDX_W-1:0] access_store_read_index,
    output logic [PROG_WORD_W-1:0] store_access_read_data,
    output gmb_prog_t store_ctrl_prog
);

  localparam logic [PROG_IDX_W-1:0] INDEX_COUNT = PROG_IDX_W'(PROG_ELEMS);

  gmb_prog_t prog_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_q <= PROG_MARCH_CM;
    end else if (access_store_write) begin
      if (access_store_write_index == INDEX_COUNT) begin
        prog_q.elem_count <= access_store_write_data[ELEM_CNT_W-1:0];
      end else if (access_store_write_index < INDEX_COUNT) begin
        prog_q.elems[access_store_write_index[ELEM_IDX_W-1:0]] <= access_store_write_data;
      end
    end
  end

  // readback
  always_comb begin
    store_access_read_data = '0;
    if (access_store_read_index == INDEX_COUNT) begin
      store_access_read_data[ELEM_CNT_W-1:0] = prog_q.elem_count;
    end else if (access_store_read_index < INDEX_COUNT) begin
      store_access_read_data = prog_q.elems[access_store_read_index[ELEM_IDX_W-1:0]];
    end
  end

  assign store_ctrl_prog = prog_q;

endmodule
