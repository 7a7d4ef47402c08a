module gmb_ram_2p #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input logic clk,
    input logic write_en,
    input logic [ADDR_W-1:0] write_addr,
    input logic [WIDTH-1:0] write_data,
    input logic read_en,
    input logic [ADDR_W-1:0] read_addr,
    output logic [WIDTH-1:0] read_data
);

  // Arrays over 4,096 bits are mapped to platform macros in the layout build, so the
  // array stays without reset and is read only through the registered port.
  logic [WIDTH-1:0] mem_array[DEPTH];

  always_ff @(posedge clk) begin
    if (write_en) begin
      mem_array[write_addr] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_data <= mem_array[read_addr];
    end
  end

endmodule
