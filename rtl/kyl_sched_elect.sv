module kyl_sched_elect
  import kyl_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  stamp_t                                        now,
    input  logic       [   NUM_JOBS-1:0]                  eligible,
    input  job_class_e [   NUM_JOBS-1:0]                  job_class,
    input  stamp_t     [   NUM_JOBS-1:0]                  job_deadline,
    input  stamp_t     [   NUM_JOBS-1:0]                  job_since,
    input  logic       [NUM_CLASSES-1:0][            7:0] class_weight,
    input  logic       [            3:0]                  aging_shift,
    // one winner per class, background winners two cycles behind the host winner
    output logic       [NUM_CLASSES-1:0]                  winner_valid,
    output job_id_t    [NUM_CLASSES-1:0]                  winner_job,
    output logic       [NUM_CLASSES-1:0][   NUM_JOBS-1:0] winner_onehot,
    output logic       [NUM_CLASSES-1:0]                  winner_in_class,
    // background order by key, then lowest id
    output logic       [NUM_CLASSES-1:0][NUM_CLASSES-1:0] beats,
    // background winners whose key has reached the age limit
    output logic       [NUM_CLASSES-1:0]                  winner_aged
);

  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned KEY_W = TIME_W;
  // age limit of 2^18 cycles
  localparam int unsigned AGE_LIMIT_W = 18;

  // class trees
  logic [NUM_CLASSES-1:0] tree_valid;
  job_id_t [NUM_CLASSES-1:0] tree_job;
  stamp_t [NUM_CLASSES-1:0] tree_since;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    logic [NUM_JOBS-1:0] member;

    // the pick needs the winner's index and age, never its deadline
    /* verilator lint_off UNUSEDSIGNAL */
    stamp_t tree_deadline;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        member[job] = eligible[job] && (job_class[job] == job_class_e'(class_index));
      end
    end

    kyl_sched_tree #(
        .NUM_ENTRIES(NUM_JOBS),
        .BY_DEADLINE(class_index == CLASS_HOST)
    ) u_tree (
        .clk            (clk),
        .rst_n          (rst_n),
        .entry_valid    (member),
        .entry_deadline (job_deadline),
        .entry_since    (job_since),
        .winner_valid   (tree_valid[class_index]),
        .winner_index   (tree_job[class_index]),
        .winner_deadline(tree_deadline),
        .winner_since   (tree_since[class_index])
    );
  end

  // background keys
  logic    [NUM_CLASSES-1:0]            key_valid;
  job_id_t [NUM_CLASSES-1:0]            key_job;
  logic    [NUM_CLASSES-1:0][KEY_W-1:0] key_sum;
  logic    [NUM_CLASSES-1:0]            key_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid <= '0;
    end else begin
      key_valid <= tree_valid;
      key_valid[CLASS_HOST] <= 1'b0;
    end
  end

  // The weight term is registered beside the third tree stage and added to now beside the last, so
  // the key stage adds only the age and no stage starts at the table bank select. now counts every
  // cycle, so the sum takes now + 1 for the cycle of the key stage. A swap of the scheduling table
  // reaches the keys two cycles later.
  // The sum is built from two halves, the upper one with and without the carry of the lower one,
  // kept as wires so that synthesis does not join them into one chain of KEY_W bits.
  localparam int unsigned HALF_W = KEY_W / 2;

  logic [NUM_CLASSES-1:0][KEY_W-1:0] weighted;
  logic [NUM_CLASSES-1:0][  KEY_W:0] base;
  logic [NUM_CLASSES-1:0][  KEY_W:0] base_next;
  (* keep = "true" *)
  logic [NUM_CLASSES-1:0][HALF_W:0] base_low;
  (* keep = "true" *)
  logic [NUM_CLASSES-1:0][KEY_W-HALF_W:0] base_high;
  (* keep = "true" *)
  logic [NUM_CLASSES-1:0][KEY_W-HALF_W:0] base_high_carried;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      base_low[class_index] = {1'b0, weighted[class_index][HALF_W-1:0]} + {1'b0, now[HALF_W-1:0]} +
          1'b1;
      base_high[class_index] = {1'b0, weighted[class_index][KEY_W-1:HALF_W]} +
          {1'b0, now[KEY_W-1:HALF_W]};
      base_high_carried[class_index] = {1'b0, weighted[class_index][KEY_W-1:HALF_W]} +
          {1'b0, now[KEY_W-1:HALF_W]} + 1'b1;
      base_next[class_index] = {
        base_low[class_index][HALF_W] ? base_high_carried[class_index] : base_high[class_index],
        base_low[class_index][HALF_W-1:0]
      };
    end
  end

  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      weighted[class_index] <= KEY_W'({{(KEY_W - WEIGHT_W) {1'b0}}, class_weight[class_index]} <<
                                      aging_shift);
      base[class_index] <= base_next[class_index];
    end
  end

  // Weight + now - since, with the wrap of the age found beside it. A key over 2^32 - 1 is kept
  // as its low bits and a flag, and the order stage takes it as 2^32 - 1, so that no 32-bit
  // select follows the sum.
  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      logic [KEY_W+1:0] total;
      logic             age_wraps;
      total = {1'b0, base[class_index]} + {2'b00, ~tree_since[class_index]} + 1'b1;
      age_wraps = (now < tree_since[class_index]);
      key_sum[class_index]  <= total[KEY_W-1:0];
      key_over[class_index] <= age_wraps ? total[KEY_W] : total[KEY_W+1];
      key_job[class_index]  <= tree_job[class_index];
    end
  end

  // pairwise order of the background winners
  logic    [NUM_CLASSES-1:0] order_valid;
  job_id_t [NUM_CLASSES-1:0] order_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_valid <= '0;
    end else begin
      order_valid <= key_valid;
    end
  end

  // The background winners' one-hot ids and class checks are registered beside order_job, so the
  // schedulers look a winner up without a 128-way select. A class read one cycle early is exact,
  // because a job whose class changed in the last cycle was just submitted and is not eligible.
  logic [NUM_CLASSES-1:0][NUM_JOBS-1:0] order_onehot;
  logic [NUM_CLASSES-1:0]               order_in_class;

  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        order_onehot[class_index][job] <= (key_job[class_index] == job_id_t'(job));
      end
      order_in_class[class_index] <= (job_class[key_job[class_index]] == job_class_e'(class_index));
    end
  end

  // a key at 2^32 - 1, or over it, is the largest and ties with every other such key
  logic [NUM_CLASSES-1:0] key_at_max;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      key_at_max[class_index] = key_over[class_index] || (&key_sum[class_index]);
    end
  end

  logic [NUM_CLASSES-1:0] order_aged;

  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      order_aged[class_index] <= (class_index != int'(CLASS_HOST)) && (key_at_max[class_index] ||
          (key_sum[class_index][KEY_W-1:AGE_LIMIT_W] != '0));
    end
  end

  always_ff @(posedge clk) begin
    order_job <= key_job;
    for (int row = 0; row < NUM_CLASSES; row++) begin
      for (int col = 0; col < NUM_CLASSES; col++) begin
        logic higher;
        logic same;
        higher = !key_at_max[col] && (key_at_max[row] || (key_sum[row] > key_sum[col]));
        same = (key_at_max[row] && key_at_max[col]) ||
            (!key_at_max[row] && !key_at_max[col] && (key_sum[row] == key_sum[col]));
        beats[row][col] <= (row != int'(CLASS_HOST)) && (col != int'(CLASS_HOST)) && (row != col) &&
            (higher || (same && (key_job[row] < key_job[col])));
      end
    end
  end

  always_comb begin
    winner_valid = order_valid;
    winner_job = order_job;
    winner_onehot = order_onehot;
    winner_in_class = order_in_class;
    winner_aged = order_aged;
    winner_valid[CLASS_HOST] = tree_valid[CLASS_HOST];
    winner_job[CLASS_HOST] = tree_job[CLASS_HOST];
    for (int job = 0; job < NUM_JOBS; job++) begin
      winner_onehot[CLASS_HOST][job] = (tree_job[CLASS_HOST] == job_id_t'(job));
    end
    winner_in_class[CLASS_HOST] = (job_class[tree_job[CLASS_HOST]] == CLASS_HOST);
  end

`ifndef SYNTHESIS
  // the background order is strict
  for (genvar row = 1; row < NUM_CLASSES; row++) begin : g_order_checks
    for (genvar col = 1; col < NUM_CLASSES; col++) begin : g_pair
      if (row != col) begin : g_distinct
        assert property (@(posedge clk) disable iff (!rst_n)
          order_valid[row] && order_valid[col] |-> beats[row][col] != beats[col][row])
        else $error("kyl_sched_elect: classes %0d and %0d are not ordered", row, col);
      end
    end
  end

  // the one-hot id and class check agree with the winner's id
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_lookup_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      winner_valid[class_index] |->
      winner_onehot[class_index] == (NUM_JOBS'(1) << winner_job[class_index]))
    else $error("kyl_sched_elect: one-hot id of class %0d disagrees with its winner", class_index);
    assert property (@(posedge clk) disable iff (!rst_n)
      winner_valid[class_index] && eligible[winner_job[class_index]] |->
      winner_in_class[class_index] ==
      (job_class[winner_job[class_index]] == job_class_e'(class_index)))
    else $error("kyl_sched_elect: class check of class %0d disagrees with the table", class_index);
  end

  // the halves give the full sum
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_base_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      base_next[class_index] == ({1'b0, weighted[class_index]} + {1'b0, now} + 1'b1))
    else $error("kyl_sched_elect: key base of class %0d differs from its sum", class_index);
  end

  // winner valid is known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(winner_valid))
  else $error("kyl_sched_elect: unknown winner valid");
`endif

endmodule
