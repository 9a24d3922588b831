module kyl_sched_tree
  import kyl_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = NUM_JOBS,
    parameter bit BY_DEADLINE = 1'b1,
    localparam int unsigned LEVELS = $clog2(NUM_ENTRIES),
    localparam int unsigned INDEX_W = (LEVELS > 0) ? LEVELS : 1,
    localparam int unsigned STAGES = (LEVELS + 1) / 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic   [NUM_ENTRIES-1:0] entry_valid,
    input  stamp_t [NUM_ENTRIES-1:0] entry_deadline,
    input  stamp_t [NUM_ENTRIES-1:0] entry_since,
    output logic                     winner_valid,
    output logic   [    INDEX_W-1:0] winner_index,
    output stamp_t                   winner_deadline,
    output stamp_t                   winner_since
);

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    stamp_t             deadline;
    stamp_t             since;
  } candidate_t;

  localparam int unsigned CANDIDATE_W = $bits(candidate_t);
  localparam int unsigned SLICE_W = 8;
  localparam int unsigned SLICES = (CANDIDATE_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PAIRS = 6;
  localparam int unsigned PAIR_01 = 0;
  localparam int unsigned PAIR_02 = 1;
  localparam int unsigned PAIR_03 = 2;
  localparam int unsigned PAIR_12 = 3;
  localparam int unsigned PAIR_13 = 4;
  localparam int unsigned PAIR_23 = 5;

  if ((NUM_ENTRIES < 2) || (NUM_ENTRIES != (1 << LEVELS))) begin : g_bad_size
    $error("kyl_sched_tree: NUM_ENTRIES must be a power of two of at least 2");
  end

  // comparison of a right entry with a left one, apart from their valid bits
  typedef struct packed {
    logic earlier_deadline;
    logic same_deadline;
    logic earlier_since;
  } order_t;

  // The sign of a difference is taken from two halves. The upper half is subtracted with and
  // without the borrow of the lower one, and the borrow picks between them, so that no comparison
  // ripples through all TIME_W bits. The parts are kept as wires, because synthesis otherwise
  // rebuilds the full-width chain wherever its estimate allows it.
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

  // earlier deadline, then eligible longer, ties to the left side with the lower ids
  function automatic logic right_wins(logic left_valid, logic right_valid, order_t order);
    return right_valid && (!left_valid || order.earlier_deadline ||
                           (order.same_deadline && order.earlier_since));
  endfunction

  function automatic int unsigned stage_level(int unsigned stage);
    return (2 * stage < LEVELS) ? 2 * stage : LEVELS;
  endfunction

  // Two tree levels per stage. The second level's four comparisons are made beside the first
  // level's two, from the stage's own registers, so that a stage holds one comparison and one
  // select rather than two of each. The winner is the same as that of the plain tree.
  //
  // A select drives the whole candidate, about 70 loads, which would need a tree of buffers in
  // its path. The comparisons are kept as wires and each select is built once per slice of
  // SLICE_W candidate bits from them, a few gates a copy, so no select net has more than about
  // 2 * SLICE_W loads. Without the attributes synthesis joins the copies again and moves the
  // second-level comparisons behind the first select.
  for (genvar stage = 0; stage <= STAGES; stage++) begin : g_stage
    localparam int unsigned WIDTH = NUM_ENTRIES >> stage_level(stage);

    logic       node_valid[WIDTH];
    candidate_t node      [WIDTH];

    if (stage == 0) begin : g_leaves
      always_comb begin
        for (int i = 0; i < WIDTH; i++) begin
          node_valid[i]    = entry_valid[i];
          node[i].index    = INDEX_W'(i);
          node[i].deadline = BY_DEADLINE ? entry_deadline[i] : '0;
          node[i].since    = entry_since[i];
        end
      end
    end else begin : g_merge
      localparam int unsigned SPAN = 1 << (stage_level(stage) - stage_level(stage - 1));

      logic       merged_valid[WIDTH];
      candidate_t merged      [WIDTH];

      if (SPAN == 4) begin : g_four
        // pair comparisons, the later entry against the earlier one: 01, 02, 03, 12, 13, 23
        (* keep = "true" *)
        pair_parts_t [WIDTH-1:0][PAIRS-1:0] pair_parts;
        (* keep = "true" *)
        order_t [WIDTH-1:0][PAIRS-1:0] pair_order;
        (* dont_touch = "true" *)
        logic [WIDTH-1:0][SLICES-1:0][3:0] pick_copy;

        always_comb begin
          for (int i = 0; i < WIDTH; i++) begin
            int pair;
            pair = 0;
            for (int left = 0; left < 4; left++) begin
              for (int right = left + 1; right < 4; right++) begin
                pair_parts[i][pair] = pair_parts_of(
                  g_stage[stage-1].node[4*i+left].deadline,
                  g_stage[stage-1].node[4*i+left].since,
                  g_stage[stage-1].node[4*i+right].deadline,
                  g_stage[stage-1].node[4*i+right].since
                );
                pair_order[i][pair] = compare(
                  pair_parts[i][pair],
                  g_stage[stage-1].node[4*i+left].deadline,
                  g_stage[stage-1].node[4*i+right].deadline
                );
                pair++;
              end
            end
          end
        end

        always_comb begin
          for (int i = 0; i < WIDTH; i++) begin
            logic valid      [    4];
            logic wins       [PAIRS];
            logic right_half;

            for (int k = 0; k < 4; k++) begin
              valid[k] = g_stage[stage-1].node_valid[4*i+k];
            end
            wins[PAIR_01] = right_wins(valid[0], valid[1], pair_order[i][PAIR_01]);
            wins[PAIR_02] = right_wins(valid[0], valid[2], pair_order[i][PAIR_02]);
            wins[PAIR_03] = right_wins(valid[0], valid[3], pair_order[i][PAIR_03]);
            wins[PAIR_12] = right_wins(valid[1], valid[2], pair_order[i][PAIR_12]);
            wins[PAIR_13] = right_wins(valid[1], valid[3], pair_order[i][PAIR_13]);
            wins[PAIR_23] = right_wins(valid[2], valid[3], pair_order[i][PAIR_23]);

            if (wins[PAIR_01]) begin
              right_half = wins[PAIR_23] ? wins[PAIR_13] : wins[PAIR_12];
            end else begin
              right_half = wins[PAIR_23] ? wins[PAIR_03] : wins[PAIR_02];
            end

            for (int slice = 0; slice < SLICES; slice++) begin
              pick_copy[i][slice][0] = !right_half && !wins[PAIR_01];
              pick_copy[i][slice][1] = !right_half && wins[PAIR_01];
              pick_copy[i][slice][2] = right_half && !wins[PAIR_23];
              pick_copy[i][slice][3] = right_half && wins[PAIR_23];
            end
          end
        end

        always_comb begin
          for (int i = 0; i < WIDTH; i++) begin
            logic [CANDIDATE_W-1:0] entry  [4];
            logic [CANDIDATE_W-1:0] picked;

            for (int k = 0; k < 4; k++) begin
              entry[k] = g_stage[stage-1].node[4*i+k];
            end

            for (int bit_index = 0; bit_index < CANDIDATE_W; bit_index++) begin
              picked[bit_index] = |(pick_copy[i][bit_index/SLICE_W] &
                                    {entry[3][bit_index], entry[2][bit_index],
                                     entry[1][bit_index], entry[0][bit_index]});
            end

            merged_valid[i] = g_stage[stage-1].node_valid[4*i] ||
                g_stage[stage-1].node_valid[4*i+1] || g_stage[stage-1].node_valid[4*i+2] ||
                g_stage[stage-1].node_valid[4*i+3];
            merged[i] = picked;
          end
        end
      end else begin : g_two
        (* keep = "true" *)
        pair_parts_t [WIDTH-1:0] pair_parts;
        (* keep = "true" *)
        order_t [WIDTH-1:0] pair_order;
        (* dont_touch = "true" *)
        logic [WIDTH-1:0][SLICES-1:0] right_copy;

        always_comb begin
          for (int i = 0; i < WIDTH; i++) begin
            pair_parts[i] = pair_parts_of(
              g_stage[stage-1].node[2*i].deadline,
              g_stage[stage-1].node[2*i].since,
              g_stage[stage-1].node[2*i+1].deadline,
              g_stage[stage-1].node[2*i+1].since
            );
            pair_order[i] = compare(
              pair_parts[i],
              g_stage[stage-1].node[2*i].deadline,
              g_stage[stage-1].node[2*i+1].deadline
            );
            for (int slice = 0; slice < SLICES; slice++) begin
              right_copy[i][slice] = right_wins(g_stage[stage-1].node_valid[2*i],
                                                g_stage[stage-1].node_valid[2*i+1], pair_order[i]);
            end
          end
        end

        always_comb begin
          for (int i = 0; i < WIDTH; i++) begin
            logic [CANDIDATE_W-1:0] left_entry;
            logic [CANDIDATE_W-1:0] right_entry;
            logic [CANDIDATE_W-1:0] picked;

            left_entry  = g_stage[stage-1].node[2*i];
            right_entry = g_stage[stage-1].node[2*i+1];
            for (int bit_index = 0; bit_index < CANDIDATE_W; bit_index++) begin
              picked[bit_index] = right_copy[i][bit_index/SLICE_W] ? right_entry[bit_index] :
                  left_entry[bit_index];
            end

            merged_valid[i] = g_stage[stage-1].node_valid[2*i] ||
                g_stage[stage-1].node_valid[2*i+1];
            merged[i] = picked;
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int i = 0; i < WIDTH; i++) begin
            node_valid[i] <= 1'b0;
          end
        end else begin
          node_valid <= merged_valid;
        end
      end

      always_ff @(posedge clk) begin
        node <= merged;
      end
    end
  end

  assign winner_valid    = g_stage[STAGES].node_valid[0];
  assign winner_index    = g_stage[STAGES].node[0].index;
  assign winner_deadline = g_stage[STAGES].node[0].deadline;
  assign winner_since    = g_stage[STAGES].node[0].since;

`ifndef SYNTHESIS
  int unsigned settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled < STAGES) begin
      settled <= settled + 1;
    end
  end

  // a winner comes out exactly when some entry was valid STAGES cycles before
  assert property (@(posedge clk) disable iff (!rst_n)
    (settled == STAGES) |-> winner_valid == $past(
      |entry_valid, STAGES
  ))
  else $error("kyl_sched_tree: winner valid disagrees with the entries it was elected from");
  assert property (@(posedge clk) disable iff (!rst_n) winner_valid |-> !$isunknown(winner_index))
  else $error("kyl_sched_tree: valid winner with unknown index");

  // the select copies of a group are equal and pick exactly one entry
  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_copy_checks
    if (stage_level(stage) - stage_level(stage - 1) == 2) begin : g_four_checks
      localparam int unsigned WIDTH = NUM_ENTRIES >> stage_level(stage);

      logic copies_agree;

      always_comb begin
        copies_agree = 1'b1;
        for (int i = 0; i < WIDTH; i++) begin
          for (int slice = 0; slice < SLICES; slice++) begin
            if ((g_stage[stage].g_merge.g_four.pick_copy[i][slice] !=
                 g_stage[stage].g_merge.g_four.pick_copy[i][0]) ||
                !$onehot(
                    g_stage[stage].g_merge.g_four.pick_copy[i][slice]
                )) begin
              copies_agree = 1'b0;
            end
          end
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n) copies_agree)
      else $error("kyl_sched_tree: select copies of stage %0d disagree", stage);
    end
  end
`endif

endmodule
