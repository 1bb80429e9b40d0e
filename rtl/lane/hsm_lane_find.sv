// ============================================================================
// hsm_lane_find.sv : first set bit of a vector, as a balanced tree
// ============================================================================

// HIGHEST picks the highest set bit, otherwise the lowest. WIDTH is a power
// of 2. The tree keeps the depth at log2(WIDTH) two-way selects, where a
// loop written as a chain would not.
module hsm_lane_find #(
    parameter int WIDTH   = 256,
    parameter bit HIGHEST = 1'b0,
    parameter int INDEX_W = $clog2(WIDTH)
) (
    input  logic [  WIDTH-1:0] bits,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  // Node n has children 2n and 2n+1; the leaves are nodes WIDTH to 2 WIDTH - 1
  logic               node_valid[2*WIDTH];
  logic [INDEX_W-1:0] node_index[2*WIDTH];

  for (genvar i = 0; i < WIDTH; i++) begin : g_leaves
    assign node_valid[WIDTH+i] = bits[i];
    assign node_index[WIDTH+i] = INDEX_W'(i);
  end

  for (genvar n = 1; n < WIDTH; n++) begin : g_nodes
    logic take_high;

    assign take_high = HIGHEST ? node_valid[2*n+1] : !node_valid[2*n];
    assign node_valid[n] = node_valid[2*n] || node_valid[2*n+1];
    assign node_index[n] = take_high ? node_index[2*n+1] : node_index[2*n];
  end

  assign node_valid[0] = 1'b0;
  assign node_index[0] = '0;
  assign found = node_valid[1];
  assign index = node_index[1];

endmodule
