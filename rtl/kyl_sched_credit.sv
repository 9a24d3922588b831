module kyl_sched_credit
  import kyl_pkg::*;
#(
    localparam int unsigned SHARE_W = 8,
    localparam int unsigned WINDOW_W = 8,
    // 256 · W with W up to 255, its sign, and room for one step past the limit
    localparam int unsigned CREDIT_W = SHARE_W + WINDOW_W + 2,
    // ±256 and one step of up to 256 past it
    localparam int unsigned CORE_CREDIT_W = SHARE_W + 3,
    localparam int unsigned LIMIT_W = $clog2(NUM_SOFT + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [ SHARE_W-1:0] soft_share,
    input  logic        [WINDOW_W-1:0] credit_window,
    input  logic        [NUM_SOFT-1:0] iteration_done,
    input  logic        [NUM_SOFT-1:0] iteration_host,
    input  logic                       background_waiting,
    input  logic        [NUM_SOFT-1:0] background_runnable,
    input  logic        [NUM_SOFT-1:0] protectable,
    output logic signed [CREDIT_W-1:0] credit,
    output logic                       credit_positive,
    output logic        [NUM_SOFT-1:0] protectable_kept,
    output logic        [ LIMIT_W-1:0] protect_limit,
    output logic        [NUM_SOFT-1:0] core_positive,
    output logic        [NUM_SOFT-1:0] core_positive_after_host,
    output logic        [NUM_SOFT-1:0] core_positive_after_background
);

  localparam int unsigned SHARE_STEP_W = SHARE_W + 2;
  localparam int unsigned DELTA_W = SHARE_STEP_W + $clog2(NUM_SOFT);
  localparam int unsigned HALF_SHARE = 128;
  localparam int unsigned CORE_LIMIT = 256;

  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic signed [CORE_CREDIT_W-1:0] core_credit_t;

  // steps of the iterations that ended this cycle
  delta_t delta;
  delta_t delta_sum;

  always_comb begin
    delta_sum = '0;
    for (int core = 0; core < NUM_SOFT; core++) begin
      if (iteration_done[core] && !iteration_host[core]) begin
        delta_sum = delta_sum - delta_t'({1'b0, 9'd256 - {1'b0, soft_share}});
      end else if (iteration_done[core] && background_waiting) begin
        delta_sum = delta_sum + delta_t'({1'b0, soft_share});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta <= '0;
    end else begin
      delta <= delta_sum;
    end
  end

  // accumulate and hold within ±256 · W, also when the window shrinks
  credit_t limit;
  credit_t sum;

  assign limit = credit_t'({credit_window, 8'd0});
  assign sum   = credit + credit_t'(delta);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= '0;
    end else if (sum > limit) begin
      credit <= limit;
    end else if (sum < -limit) begin
      credit <= -limit;
    end else begin
      credit <= sum;
    end
  end

  assign credit_positive = (credit > 0);

  // protected cores: as many as the share asks for, within the cores that may take background work
  // The target is twice the share while one core carries it, held at 255, also above half the share
  // when only one core is protectable.
  logic         [LIMIT_W-1:0] protectable_count;
  logic         [LIMIT_W-1:0] limit_next;
  logic         [SHARE_W-1:0] target;
  core_credit_t               host_step;
  core_credit_t               background_step;

  always_comb begin
    protectable_count = '0;
    for (int core = 0; core < NUM_SOFT; core++) begin
      protectable_count = protectable_count + LIMIT_W'(protectable[core]);
    end
  end

  always_comb begin
    if ((soft_share > SHARE_W'(HALF_SHARE)) || (protectable_count < LIMIT_W'(1))) begin
      limit_next = protectable_count;
    end else begin
      limit_next = LIMIT_W'(1);
    end
  end

  always_comb begin
    if (limit_next > LIMIT_W'(1)) begin
      target = soft_share;
    end else if (soft_share[SHARE_W-1]) begin
      target = '1;
    end else begin
      target = {soft_share[SHARE_W-2:0], 1'b0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      protect_limit    <= '0;
      protectable_kept <= '0;
      host_step        <= '0;
      background_step  <= '0;
    end else begin
      protect_limit    <= limit_next;
      protectable_kept <= protectable;
      host_step        <= core_credit_t'({1'b0, target});
      background_step  <= -core_credit_t'({1'b0, 9'd256 -{1'b0, target}});
    end
  end

  // core credits, stepped two cycles after each iteration pulse
  core_credit_t [NUM_SOFT-1:0] core_credit;
  core_credit_t [NUM_SOFT-1:0] core_delta;

  function automatic core_credit_t clamp_core(core_credit_t value);
    if (value > core_credit_t'(CORE_LIMIT)) begin
      return core_credit_t'(CORE_LIMIT);
    end else if (value < -core_credit_t'(CORE_LIMIT)) begin
      return -core_credit_t'(CORE_LIMIT);
    end
    return value;
  endfunction

  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_core
    core_credit_t core_next;
    core_credit_t after_host;
    core_credit_t after_background;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        core_delta[core] <= '0;
      end else if (iteration_done[core] && !iteration_host[core]) begin
        core_delta[core] <= background_step;
      end else if (iteration_done[core] && background_runnable[core]) begin
        core_delta[core] <= host_step;
      end else begin
        core_delta[core] <= '0;
      end
    end

    // the credit after the pass that runs now, for the choice at its end
    assign core_next        = clamp_core(core_credit[core] + core_delta[core]);
    assign after_host       = clamp_core(core_next + host_step);
    assign after_background = clamp_core(core_next + background_step);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        core_credit[core]                    <= '0;
        core_positive[core]                  <= 1'b0;
        core_positive_after_host[core]       <= 1'b0;
        core_positive_after_background[core] <= 1'b0;
      end else begin
        core_credit[core]                    <= core_next;
        core_positive[core]                  <= (core_next > 0);
        core_positive_after_host[core]       <= (after_host > 0);
        core_positive_after_background[core] <= (after_background > 0);
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) (credit <= credit_t'({$past(
      credit_window
  ), 8'd0})) && (credit >= -credit_t'({$past(
      credit_window
  ), 8'd0})))
  else $error("kyl_sched_credit: credit %0d outside the window", credit);

  assert property (@(posedge clk) disable iff (!rst_n)
    (protect_limit <= LIMIT_W'(NUM_SOFT)) && ($countones(
      protectable_kept
  ) >= int'(protect_limit)))
  else
    $error(
        "kyl_sched_credit: %0d cores to protect of %0d protectable",
        protect_limit,
        $countones(
            protectable_kept
        )
    );

  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_core_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      (core_credit[core] <= core_credit_t'(CORE_LIMIT)) &&
      (core_credit[core] >= -core_credit_t'(CORE_LIMIT)))
    else
      $error("kyl_sched_credit: core %0d credit %0d outside its limits", core, core_credit[core]);

    assert property (@(posedge clk) disable iff (!rst_n)
      core_positive[core] == (core_credit[core] > 0))
    else $error("kyl_sched_credit: core %0d credit sign out of step", core);
  end

  // a core credit is spent once m = ceil(256 / (256 - t)) background iterations have landed since
  // the core's last host iteration, which is once their cost reaches 256; a new target starts the
  // count again
  logic [ SHARE_W-1:0]      target_1;
  logic [ SHARE_W-1:0]      target_2;
  logic [NUM_SOFT-1:0]      background_1;
  logic [NUM_SOFT-1:0]      host_1;
  logic [NUM_SOFT-1:0][8:0] background_landed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_1          <= '0;
      target_2          <= '0;
      background_1      <= '0;
      host_1            <= '0;
      background_landed <= '0;
    end else begin
      target_1     <= target;
      target_2     <= target_1;
      background_1 <= iteration_done & ~iteration_host;
      host_1       <= iteration_done & iteration_host;
      for (int core = 0; core < NUM_SOFT; core++) begin
        if (host_1[core] || (target != target_1) || (target_1 != target_2)) begin
          background_landed[core] <= '0;
        end else if (background_1[core] && (background_landed[core] != '1)) begin
          background_landed[core] <= background_landed[core] + 1'b1;
        end
      end
    end
  end

  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_spend_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      (target == target_1) && (target_1 == target_2) &&
      (18'(background_landed[core]) * 18'(9'd256 - {1'b0, target}) >= 18'd256) |->
      (core_credit[core] <= 0))
    else
      $error(
          "kyl_sched_credit: core %0d credit %0d positive after %0d background iterations",
          core,
          core_credit[core],
          background_landed[core]
      );
  end
`endif

endmodule
