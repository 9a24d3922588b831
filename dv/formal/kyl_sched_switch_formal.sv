module kyl_sched_switch_formal
  import kyl_pkg::*;
(
    input logic                                          clk,
    input stamp_t                                        now,
    input logic       [   NUM_JOBS-1:0]                  soft_eligible,
    input logic       [   NUM_JOBS-1:0]                  job_abort_mark,
    input job_class_e [   NUM_JOBS-1:0]                  job_class,
    input stamp_t     [   NUM_JOBS-1:0]                  job_deadline,
    input stamp_t     [   NUM_JOBS-1:0]                  job_since,
    input logic       [NUM_CLASSES-1:0][            7:0] class_weight,
    input logic       [            3:0]                  aging_shift,
    input logic       [   NUM_SOFT-1:0][NUM_CLASSES-1:0] class_mask,
    input logic       [            7:0]                  soft_share,
    input logic       [            7:0]                  credit_window,
    input logic       [   NUM_SOFT-1:0]                  core_enabled,
    input logic       [   NUM_SOFT-1:0]                  core_draining,
    input ctx_state_e [   NUM_SOFT-1:0][    NUM_CTX-1:0] ctx_state,
    input job_id_t    [   NUM_SOFT-1:0][    NUM_CTX-1:0] ctx_job,
    input logic       [   NUM_SOFT-1:0][    NUM_CTX-1:0] ctx_host,
    input logic       [   NUM_SOFT-1:0]                  iteration_done,
    input logic       [   NUM_SOFT-1:0]                  iteration_host,
    input logic       [   NUM_SOFT-1:0][    NUM_CTX-1:0] llr_pending
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic     [NUM_SOFT-1:0] switch_valid;
  ctx_idx_t [NUM_SOFT-1:0] switch_ctx;

  kyl_sched_soft u_soft (
      .clk                (clk),
      .rst_n              (rst_n),
      .now                (now),
      .soft_eligible      (soft_eligible),
      .job_abort_mark     (job_abort_mark),
      .job_class          (job_class),
      .job_deadline       (job_deadline),
      .job_since          (job_since),
      .class_weight       (class_weight),
      .aging_shift        (aging_shift),
      .class_mask         (class_mask),
      .soft_share         (soft_share),
      .credit_window      (credit_window),
      .core_enabled       (core_enabled),
      .core_draining      (core_draining),
      .ctx_state          (ctx_state),
      .ctx_job            (ctx_job),
      .ctx_host           (ctx_host),
      .iteration_done     (iteration_done),
      .iteration_host     (iteration_host),
      .llr_pending        (llr_pending),
      .soft_dispatch_valid(),
      .soft_dispatch_job  (),
      .soft_dispatch_core (),
      .soft_dispatch_ctx  (),
      .dispatch_pending   (),
      .switch_valid       (switch_valid),
      .switch_ctx         (switch_ctx),
      .yield_valid        (),
      .yield_ctx          (),
      .cancel_req_valid   (),
      .cancel_req_core    (),
      .cancel_req_ctx     ()
  );

  // the core states are those a core can report
  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        assume (ctx_state[core][ctx] <= CTX_UNLOADING);
      end
      assume (!((ctx_state[core][0] == CTX_RUNNING) && (ctx_state[core][1] == CTX_RUNNING)));
    end
  end

  // cores that may take background work: enabled, not draining, and a background class allowed
  logic [NUM_SOFT-1:0] protectable;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      protectable[core] = core_enabled[core] && !core_draining[core] &&
          (class_mask[core][NUM_CLASSES-1:1] != '0);
    end
  end

  // target of a core's own iterations, from the share and the protectable cores two cycles back as
  // the credit steps use them
  logic [7:0]          share_1;
  logic [7:0]          share_2;
  logic [NUM_SOFT-1:0] protectable_1;
  logic [NUM_SOFT-1:0] protectable_2;

  always_ff @(posedge clk) begin
    share_1       <= soft_share;
    share_2       <= share_1;
    protectable_1 <= protectable;
    protectable_2 <= protectable_1;
  end

  function automatic int limit_of(logic [7:0] share, logic [NUM_SOFT-1:0] cores);
    int count;
    count = $countones(cores);
    if ((share <= 8'd128) && (count > 1)) return 1;
    return count;
  endfunction

  function automatic int target_of(logic [7:0] share, logic [NUM_SOFT-1:0] cores);
    if (limit_of(share, cores) == 2) return int'(share);
    return (2 * int'(share) > 255) ? 255 : 2 * int'(share);
  endfunction

  function automatic int clamp_core(int value);
    if (value > 256) return 256;
    if (value < -256) return -256;
    return value;
  endfunction

  // the choice of each core: its contexts, the credits and the protection
  logic     [NUM_SOFT-1:0]              pool_positive;
  logic     [NUM_SOFT-1:0]              core_positive_ahead;
  logic     [NUM_SOFT-1:0]              background_chosen;
  logic     [NUM_SOFT-1:0][NUM_CTX-1:0] host_waiting;
  logic     [NUM_SOFT-1:0][NUM_CTX-1:0] host_running_in;
  logic     [NUM_SOFT-1:0][NUM_CTX-1:0] background_held;
  logic     [NUM_SOFT-1:0][NUM_CTX-1:0] background_runnable;
  logic     [NUM_SOFT-1:0]              protection_allowed;
  int                                   protected_count;

  always_comb begin
    protected_count = 0;
    for (int core = 0; core < NUM_SOFT; core++) begin
      int credit_ahead;
      logic host_running;
      logic background_running;
      host_running       = 1'b0;
      background_running = 1'b0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_state[core][ctx] == CTX_RUNNING) begin
          host_running       = ctx_host[core][ctx];
          background_running = !ctx_host[core][ctx];
        end
        host_waiting[core][ctx] = u_soft.taken[core][ctx] && u_soft.held_host[core][ctx] &&
            (ctx_state[core][ctx] != CTX_RUNNING) && (ctx_state[core][ctx] != CTX_UNLOADING);
        host_running_in[core][ctx] = u_soft.taken[core][ctx] && u_soft.held_host[core][ctx] &&
            (ctx_state[core][ctx] == CTX_RUNNING);
        background_held[core][ctx] = u_soft.taken[core][ctx] && !u_soft.held_host[core][ctx] &&
            (ctx_state[core][ctx] != CTX_UNLOADING);
        background_runnable[core][ctx] = u_soft.taken[core][ctx] &&
            !u_soft.held_host[core][ctx] && ((ctx_state[core][ctx] == CTX_LOADED) ||
            (ctx_state[core][ctx] == CTX_RUNNING) || (ctx_state[core][ctx] == CTX_SUSPENDED)) &&
            !job_abort_mark[ctx_job[core][ctx]] && !core_draining[core];
      end
      credit_ahead = int'(u_soft.u_credit.core_credit[core]);
      if (host_running) credit_ahead = clamp_core(credit_ahead + target_of(share_2, protectable_2));
      else if (background_running)
        credit_ahead = clamp_core(credit_ahead - (256 - target_of(share_2, protectable_2)));
      pool_positive[core]       = (u_soft.u_credit.credit > 0);
      core_positive_ahead[core] = (credit_ahead > 0);
      background_chosen[core]   = u_soft.protect[core] && pool_positive[core] &&
          core_positive_ahead[core];
      protection_allowed[core]  = pool_positive[core] && !core_draining[core] &&
          protectable_1[core] && (background_runnable[core] != '0);
      protected_count += int'(u_soft.protect[core]);
    end
  end

  // what the scheduler must request in the next cycle
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] host_due;
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] background_due;
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] background_named;
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] background_target;
  logic [NUM_SOFT-1:0]              allowed_1;
  int                               protect_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_due          <= '0;
      background_due    <= '0;
      background_named  <= '0;
      background_target <= '0;
      allowed_1         <= '0;
      protect_limit     <= 1;
    end else begin
      for (int core = 0; core < NUM_SOFT; core++) begin
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          host_due[core][ctx] <= host_waiting[core][ctx] && background_held[core][NUM_CTX-1-ctx] &&
              !(background_chosen[core] && background_runnable[core][NUM_CTX-1-ctx]);
          background_due[core][ctx] <= background_chosen[core] && background_runnable[core][ctx] &&
              (host_waiting[core][NUM_CTX-1-ctx] || host_running_in[core][NUM_CTX-1-ctx]);
          background_named[core][ctx] <= background_chosen[core] && background_runnable[core][ctx];
          background_target[core][ctx] <= background_held[core][ctx];
        end
      end
      allowed_1     <= protection_allowed;
      protect_limit <= limit_of(share_1, protectable_1);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int core = 0; core < NUM_SOFT; core++) begin
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          // a host context placed, loading, loaded or suspended beside a background context is
          // requested unless the choice picks the background context, and a chosen background
          // context is requested beside a waiting or running host context
          assert (!host_due[core][ctx] ||
                  (switch_valid[core] && (switch_ctx[core] == ctx_idx_t'(ctx))));
          assert (!background_due[core][ctx] ||
                  (switch_valid[core] && (switch_ctx[core] == ctx_idx_t'(ctx))));
          // a switch names a background context only when the choice picks it
          assert (!(switch_valid[core] && (switch_ctx[core] == ctx_idx_t'(ctx)) &&
                    background_target[core][ctx]) || background_named[core][ctx]);
        end
        // protection only while the pool credit is positive, the core protectable and not
        // draining, and with a runnable background context
        assert (!u_soft.protect[core] || allowed_1[core]);
      end
      // at most one protected core, two for a share above 128, and never more than the
      // protectable cores
      assert (protected_count <= protect_limit);
      cover (switch_valid[0] && (host_due[0] != '0));
      cover (switch_valid[1] && (background_due[1] != '0));
      cover ((share_2 > 8'd128) && (protect_limit == 1) && (u_soft.protect == 2'b10));
    end
  end

endmodule
