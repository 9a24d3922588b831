module m137_lowest #(
    parameter int unsigned BLOCK_W = 4
) (
    input  logic [2**BLOCK_W-1:0] bits,
    input  logic [  BLOCK_W-1:0] missing,
    output logic                 found,
    output logic [  BLOCK_W-1:0] offset
);

  localparam int unsigned BLOCK = 2 ** BLOCK_W;

  typedef logic [BLOCK_W-1:0] offset_t;

  typedef struct packed {
    logic    found;
    offset_t offset;
  } block_pick_t;

  // The array of the fault lacks its top entry, which only the first level reads. That read is
  // taken from a free input, because a simulator may return any value for it.
  function automatic block_pick_t lowest_in_block(input logic [BLOCK-1:0] bits,
                                                  input offset_t missing);
    logic    [BLOCK-1:0] found;
    offset_t [BLOCK-2:0] offset;
    offset_t             right;
    found  = bits;
    offset = '0;
    for (int level = 0; level < int'(BLOCK_W); level++) begin
      for (int node = 0; node < int'(BLOCK >> (level + 1)); node++) begin
        right = (2 * node + 1 < BLOCK - 1) ? offset[2*node+1] : missing;
        offset[node] = found[2*node] ? offset[2*node] : (right | (offset_t'(1) << level));
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return '{found: found[0], offset: offset[0]};
  endfunction

  assign {found, offset} = lowest_in_block(bits, missing);

endmodule
