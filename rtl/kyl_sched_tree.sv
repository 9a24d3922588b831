module kyl_sched_tree
  import kyl_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = NUM_JOBS,
    parameter int unsigned LEVELS_PER_STAGE = 2,
    parameter bit BY_DEADLINE = 1'b1,
    localparam int unsigned LEVELS = $clog2(NUM_ENTRIES),
    localparam int unsigned INDEX_W = (LEVELS > 0) ? LEVELS : 1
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
    same_deadline    = !BY_DEADLINE || (deadline_diff == '0);
    earlier_since    = since_diff[TIME_W-1];
    return right_valid && (!left_valid || earlier_deadline || (same_deadline && earlier_since));
  endfunction

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned WIDTH = NUM_ENTRIES >> level;
    localparam bit STAGED = (level > 0) && (((level % LEVELS_PER_STAGE) == 0) || (level == LEVELS));

    logic       node_valid[WIDTH];
    candidate_t node      [WIDTH];

    if (level == 0) begin : g_leaves
      always_comb begin
        for (int i = 0; i < WIDTH; i++) begin
          node_valid[i]    = entry_valid[i];
          node[i].index    = INDEX_W'(i);
          node[i].deadline = BY_DEADLINE ? entry_deadline[i] : '0;
          node[i].since    = entry_since[i];
        end
      end
    end else begin : g_merge
      logic       merged_valid[WIDTH];
      candidate_t merged      [WIDTH];

      always_comb begin
        for (int i = 0; i < WIDTH; i++) begin
          merged_valid[i] = g_level[level-1].node_valid[2*i] || g_level[level-1].node_valid[2*i+1];
          merged[i] = right_wins(
            g_level[level-1].node_valid[2*i],
            g_level[level-1].node[2*i].deadline,
            g_level[level-1].node[2*i].since,
            g_level[level-1].node_valid[2*i+1],
            g_level[level-1].node[2*i+1].deadline,
            g_level[level-1].node[2*i+1].since
          ) ? g_level[level-1].node[2*i+1] : g_level[level-1].node[2*i];
        end
      end

      if (STAGED) begin : g_stage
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
      end else begin : g_pass
        assign node_valid = merged_valid;
        assign node       = merged;
      end
    end
  end

  assign winner_valid    = g_level[LEVELS].node_valid[0];
  assign winner_index    = g_level[LEVELS].node[0].index;
  assign winner_deadline = g_level[LEVELS].node[0].deadline;
  assign winner_since    = g_level[LEVELS].node[0].since;

`ifndef SYNTHESIS
  localparam int unsigned LATENCY = (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;

  int unsigned settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled < LATENCY) begin
      settled <= settled + 1;
    end
  end

  // a winner comes out exactly when some entry was valid LATENCY cycles before
  assert property (@(posedge clk) disable iff (!rst_n)
    (settled == LATENCY) |-> winner_valid == $past(
      |entry_valid, LATENCY
  ))
  else $error("kyl_sched_tree: winner valid disagrees with the entries it was elected from");
  assert property (@(posedge clk) disable iff (!rst_n) winner_valid |-> !$isunknown(winner_index))
  else $error("kyl_sched_tree: valid winner with unknown index");
`endif

endmodule
