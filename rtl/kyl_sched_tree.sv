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

  if ((NUM_ENTRIES < 2) || (NUM_ENTRIES != (1 << LEVELS))) begin : g_bad_size
    $error("kyl_sched_tree: NUM_ENTRIES must be a power of two of at least 2");
  end

  // earlier deadline, then eligible longer, ties to the left side with the lower ids
  function automatic logic right_wins(logic left_valid, stamp_t left_deadline, stamp_t left_since,
                                      logic right_valid, stamp_t right_deadline,
                                      stamp_t right_since);
    stamp_t deadline_diff;
    stamp_t since_diff;
    logic   earlier_deadline;
    logic   same_deadline;
    logic   earlier_since;
    deadline_diff    = right_deadline - left_deadline;
    since_diff       = right_since - left_since;
    earlier_deadline = BY_DEADLINE && deadline_diff[TIME_W-1];
    same_deadline    = !BY_DEADLINE || (right_deadline == left_deadline);
    earlier_since    = since_diff[TIME_W-1];
    return right_valid && (!left_valid || earlier_deadline || (same_deadline && earlier_since));
  endfunction

  function automatic int unsigned stage_level(int unsigned stage);
    return (2 * stage < LEVELS) ? 2 * stage : LEVELS;
  endfunction

  // Two tree levels per stage. The second level's four comparisons are made beside the first
  // level's two, from the stage's own registers, so that a stage holds one comparison and one
  // select rather than two of each. The winner is the same as that of the plain tree.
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
        always_comb begin
          for (int i = 0; i < WIDTH; i++) begin
            logic       valid      [4];
            candidate_t entry      [4];
            logic       over       [4] [4];
            logic       left_pick;
            logic       right_pick;
            logic       right_half;

            for (int k = 0; k < 4; k++) begin
              valid[k] = g_stage[stage-1].node_valid[4*i+k];
              entry[k] = g_stage[stage-1].node[4*i+k];
            end

            // every pair, the later entry over the earlier one
            for (int left = 0; left < 4; left++) begin
              for (int right = 0; right < 4; right++) begin
                over[left][right] = (right > left) && right_wins(
                  valid[left],
                  entry[left].deadline,
                  entry[left].since,
                  valid[right],
                  entry[right].deadline,
                  entry[right].since
                );
              end
            end

            left_pick  = over[0][1];
            right_pick = over[2][3];
            if (left_pick) begin
              right_half = right_pick ? over[1][3] : over[1][2];
            end else begin
              right_half = right_pick ? over[0][3] : over[0][2];
            end

            merged_valid[i] = valid[0] || valid[1] || valid[2] || valid[3];
            if (right_half) begin
              merged[i] = right_pick ? entry[3] : entry[2];
            end else begin
              merged[i] = left_pick ? entry[1] : entry[0];
            end
          end
        end
      end else begin : g_two
        always_comb begin
          for (int i = 0; i < WIDTH; i++) begin
            merged_valid[i] = g_stage[stage-1].node_valid[2*i] ||
                g_stage[stage-1].node_valid[2*i+1];
            merged[i] = right_wins(
              g_stage[stage-1].node_valid[2*i],
              g_stage[stage-1].node[2*i].deadline,
              g_stage[stage-1].node[2*i].since,
              g_stage[stage-1].node_valid[2*i+1],
              g_stage[stage-1].node[2*i+1].deadline,
              g_stage[stage-1].node[2*i+1].since
            ) ? g_stage[stage-1].node[2*i+1] : g_stage[stage-1].node[2*i];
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
`endif

endmodule
