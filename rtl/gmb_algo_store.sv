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
    output gmb_prog_t store_ctrl_prog,
    output logic store_ctrl_concurrent
);

  localparam logic [PROG_IDX_W-1:0] INDEX_COUNT = PROG_IDX_W'(PROG_ELEMS);

  gmb_prog_t prog_q;
  logic [PROG_ELEMS-1:0] elem_concurrent_q;
  logic [PROG_ELEMS-1:0] elem_counted;
  gmb_elem_t write_elem;
  logic unused_write_reserved;

  // a write that carries a concurrent read, judged from one element word
  function automatic logic elem_has_concurrent(logic [ELEM_ARG_W-1:0] arg,
                                               logic [OP_CNT_W-1:0] op_count, gmb_dir_e dir);
    logic found = 1'b0;
    for (int unsigned op = 0; op < PROG_OPS; op++) begin
      found = found || ((OP_CNT_W'(op) < op_count) && arg[2*op+1] && arg[CREAD_LSB+2*op+1]);
    end
    return found && (dir != DIR_PAUSE);
  endfunction

  function automatic logic [PROG_ELEMS-1:0] prog_elem_concurrent(gmb_elem_t [PROG_ELEMS-1:0] elems);
    logic [PROG_ELEMS-1:0] flags;
    for (int unsigned elem = 0; elem < PROG_ELEMS; elem++) begin
      flags[elem] = elem_has_concurrent(elems[elem].arg, elems[elem].op_count, elems[elem].dir);
    end
    return flags;
  endfunction

  localparam logic [PROG_ELEMS-1:0] RESET_CONCURRENT = prog_elem_concurrent(PROG_MARCH_CM.elems);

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

  assign write_elem = gmb_elem_t'(access_store_write_data);
  assign unused_write_reserved = ^write_elem.reserved;

  // The flag is kept per element at the write, so that START reads only an eight-bit
  // reduction and not the whole store.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_concurrent_q <= RESET_CONCURRENT;
    end else if (access_store_write && (access_store_write_index < INDEX_COUNT)) begin
      elem_concurrent_q[access_store_write_index[ELEM_IDX_W-1:0]] <=
          elem_has_concurrent(write_elem.arg, write_elem.op_count, write_elem.dir);
    end
  end

  always_comb begin
    for (int unsigned elem = 0; elem < PROG_ELEMS; elem++) begin
      elem_counted[elem] = (ELEM_CNT_W'(elem) < prog_q.elem_count);
    end
  end

  assign store_ctrl_concurrent = |(elem_concurrent_q & elem_counted);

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
