module m120_pair #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned TIME_W = 16,
    parameter int unsigned INDEX_W = 7,
    parameter int unsigned SLICE_W = 8,
    parameter bit BY_DEADLINE = 1'b1
) (
    input  logic                            node_valid  [2*WIDTH],
    input  logic [INDEX_W+2*TIME_W-1:0]     node        [2*WIDTH],
    output logic                            merged_valid[WIDTH],
    output logic [INDEX_W+2*TIME_W-1:0]     merged      [WIDTH]
);

  localparam int unsigned CANDIDATE_W = INDEX_W + 2 * TIME_W;
  localparam int unsigned SLICES = (CANDIDATE_W + SLICE_W - 1) / SLICE_W;

  typedef logic [TIME_W-1:0] stamp_t;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    stamp_t             deadline;
    stamp_t             since;
  } candidate_t;

  typedef struct packed {
    logic earlier_deadline;
    logic same_deadline;
    logic earlier_since;
  } order_t;

  localparam int unsigned HALF_W = TIME_W / 2;

  typedef struct packed {
    logic low_borrow;
    logic high_sign;
    logic high_sign_borrowed;
  } sign_parts_t;

  typedef struct packed {
    sign_parts_t deadline;
    sign_parts_t since;
  } pair_parts_t;

  function automatic sign_parts_t sign_parts(stamp_t left, stamp_t right);
    logic [HALF_W:0] low;
    logic [TIME_W-HALF_W-1:0] high;
    logic [TIME_W-HALF_W-1:0] high_borrowed;
    low           = {1'b0, right[HALF_W-1:0]} - {1'b0, left[HALF_W-1:0]};
    high          = right[TIME_W-1:HALF_W] - left[TIME_W-1:HALF_W];
    high_borrowed = right[TIME_W-1:HALF_W] - left[TIME_W-1:HALF_W] - 1'b1;
    return '{
        low_borrow: low[HALF_W],
        high_sign: high[TIME_W-HALF_W-1],
        high_sign_borrowed: high_borrowed[TIME_W-HALF_W-1]
    };
  endfunction

  function automatic pair_parts_t pair_parts_of(stamp_t left_deadline, stamp_t left_since,
                                                stamp_t right_deadline, stamp_t right_since);
    return '{
        deadline: sign_parts(left_deadline, right_deadline),
        since: sign_parts(left_since, right_since)
    };
  endfunction

  function automatic logic earlier(sign_parts_t parts);
    return parts.low_borrow ? parts.high_sign_borrowed : parts.high_sign;
  endfunction

  function automatic order_t compare(pair_parts_t parts, stamp_t left_deadline,
                                     stamp_t right_deadline);
    order_t order;
    order.earlier_deadline = BY_DEADLINE && earlier(parts.deadline);
    order.same_deadline    = !BY_DEADLINE || (right_deadline == left_deadline);
    order.earlier_since    = earlier(parts.since);
    return order;
  endfunction

  function automatic logic right_wins(logic left_valid, logic right_valid, order_t order);
    return right_valid && (!left_valid || order.earlier_deadline ||
                           (order.same_deadline && order.earlier_since));
  endfunction

  // the last stage of a tree with an odd number of levels, the only two-way stage
  pair_parts_t [WIDTH-1:0] pair_parts;
  order_t [WIDTH-1:0] pair_order;
  logic [WIDTH-1:0][SLICES-1:0] right_copy;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      candidate_t left_node;
      candidate_t right_node;
      left_node  = node[2*i];
      right_node = node[2*i+1];
      pair_parts[i] = pair_parts_of(left_node.deadline, left_node.since,
                                    right_node.deadline, right_node.since);
      pair_order[i] = compare(pair_parts[i], left_node.deadline, right_node.deadline);
      for (int slice = 0; slice < SLICES; slice++) begin
        right_copy[i][slice] = right_wins(node_valid[2*i], node_valid[2*i+1], pair_order[i]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      logic [CANDIDATE_W-1:0] left_entry;
      logic [CANDIDATE_W-1:0] right_entry;
      logic [CANDIDATE_W-1:0] picked;

      left_entry  = node[2*i];
      right_entry = node[2*i+1];
      for (int bit_index = 0; bit_index < CANDIDATE_W; bit_index++) begin
        picked[bit_index] = right_copy[i][bit_index/SLICE_W] ? right_entry[bit_index] :
            left_entry[bit_index];
      end

      merged_valid[i] = node_valid[2*i] || node_valid[2*i+1];
      merged[i] = picked;
    end
  end

endmodule
