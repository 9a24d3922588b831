module kyl_sched_soft
  import kyl_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // election vectors of the job table
    input  stamp_t                                        now,
    input  logic       [   NUM_JOBS-1:0]                  soft_eligible,
    input  logic       [   NUM_JOBS-1:0]                  job_abort_mark,
    input  job_class_e [   NUM_JOBS-1:0]                  job_class,
    input  stamp_t     [   NUM_JOBS-1:0]                  job_deadline,
    input  stamp_t     [   NUM_JOBS-1:0]                  job_since,
    // current scheduling table
    input  logic       [NUM_CLASSES-1:0][            7:0] class_weight,
    input  logic       [            3:0]                  aging_shift,
    input  logic       [   NUM_SOFT-1:0][NUM_CLASSES-1:0] class_mask,
    input  logic       [            7:0]                  soft_share,
    input  logic       [            7:0]                  credit_window,
    // soft cores and the generator
    input  logic       [   NUM_SOFT-1:0]                  core_enabled,
    input  logic       [   NUM_SOFT-1:0]                  core_draining,
    input  ctx_state_e [   NUM_SOFT-1:0][    NUM_CTX-1:0] ctx_state,
    input  job_id_t    [   NUM_SOFT-1:0][    NUM_CTX-1:0] ctx_job,
    input  logic       [   NUM_SOFT-1:0][    NUM_CTX-1:0] ctx_host,
    input  logic       [   NUM_SOFT-1:0]                  iteration_done,
    input  logic       [   NUM_SOFT-1:0]                  iteration_host,
    input  logic       [   NUM_SOFT-1:0][    NUM_CTX-1:0] llr_pending,
    // soft dispatch, always taken by the job table
    output logic                                          soft_dispatch_valid,
    output job_id_t                                       soft_dispatch_job,
    output soft_idx_t                                     soft_dispatch_core,
    output ctx_idx_t                                      soft_dispatch_ctx,
    output logic       [   NUM_SOFT-1:0]                  dispatch_pending,
    // control of the cores and the generator
    output logic       [   NUM_SOFT-1:0]                  switch_valid,
    output ctx_idx_t   [   NUM_SOFT-1:0]                  switch_ctx,
    output logic       [   NUM_SOFT-1:0]                  yield_valid,
    output ctx_idx_t   [   NUM_SOFT-1:0]                  yield_ctx,
    output logic                                          cancel_req_valid,
    output soft_idx_t                                     cancel_req_core,
    output ctx_idx_t                                      cancel_req_ctx
);

  typedef enum logic [1:0] {
    RANK_IDLE       = 2'd0,
    RANK_BACKGROUND = 2'd1,
    RANK_HOST       = 2'd2,
    RANK_PROTECTED  = 2'd3
  } rank_e;

  // soft-pool election
  logic    [NUM_CLASSES-1:0]                  winner_valid;
  job_id_t [NUM_CLASSES-1:0]                  winner_job;
  logic    [NUM_CLASSES-1:0][   NUM_JOBS-1:0] winner_onehot;
  logic    [NUM_CLASSES-1:0]                  winner_in_class;
  logic    [NUM_CLASSES-1:0][NUM_CLASSES-1:0] beats;
  logic    [NUM_CLASSES-1:0]                  winner_aged;

  // jobs picked and not yet shown by the generator or a core, out of the trees and the pick
  logic      [NUM_JOBS-1:0] in_flight;
  logic      [NUM_JOBS-1:0] soft_open;
  logic                     pick_valid;
  job_id_t                  pick_job;
  soft_idx_t                pick_core;
  ctx_idx_t                 pick_ctx;

  assign soft_open = soft_eligible & ~in_flight;

  kyl_sched_elect u_soft_elect (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .eligible       (soft_open),
      .job_class      (job_class),
      .job_deadline   (job_deadline),
      .job_since      (job_since),
      .class_weight   (class_weight),
      .aging_shift    (aging_shift),
      .winner_valid   (winner_valid),
      .winner_job     (winner_job),
      .winner_onehot  (winner_onehot),
      .winner_in_class(winner_in_class),
      .beats          (beats),
      .winner_aged    (winner_aged)
  );

  // context records, from dispatch until the generator or the core shows the job
  logic    [NUM_SOFT-1:0][NUM_CTX-1:0] placed;
  job_id_t [NUM_SOFT-1:0][NUM_CTX-1:0] placed_job;
  logic    [NUM_SOFT-1:0][NUM_CTX-1:0] placed_host;

  logic    [NUM_SOFT-1:0][NUM_CTX-1:0] loaded;
  logic    [NUM_SOFT-1:0][NUM_CTX-1:0] taken;
  job_id_t [NUM_SOFT-1:0][NUM_CTX-1:0] held_job;
  logic    [NUM_SOFT-1:0][NUM_CTX-1:0] held_host;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        loaded[core][ctx] = (ctx_state[core][ctx] != CTX_FREE);
        taken[core][ctx] = placed[core][ctx] || llr_pending[core][ctx] || loaded[core][ctx];
        held_job[core][ctx] = loaded[core][ctx] ? ctx_job[core][ctx] : placed_job[core][ctx];
        held_host[core][ctx] = loaded[core][ctx] ? ctx_host[core][ctx] : placed_host[core][ctx];
      end
    end
  end

  // The vector is kept in flops, set by the pick and cleared with its record, so the decode of the
  // recorded ids stays off the path of the pick.
  logic [NUM_JOBS-1:0] in_flight_clear;
  logic [NUM_JOBS-1:0] in_flight_set;

  always_comb begin
    in_flight_clear = '0;
    for (int core = 0; core < NUM_SOFT; core++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (placed[core][ctx] && (llr_pending[core][ctx] || loaded[core][ctx])) begin
          in_flight_clear[placed_job[core][ctx]] = 1'b1;
        end
      end
    end
    in_flight_set = '0;
    if (pick_valid) begin
      in_flight_set[pick_job] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= (in_flight & ~in_flight_clear) | in_flight_set;
    end
  end

  // winners still eligible and of their class
  logic [NUM_CLASSES-1:0] fresh;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      fresh[class_index] = winner_valid[class_index] &&
          ((soft_open & winner_onehot[class_index]) != '0) &&
          winner_in_class[class_index];
    end
  end

  // waiting work of this cycle, exact so that a stale winner never hides host work
  logic [NUM_JOBS-1:0] host_member;
  logic [NUM_JOBS-1:0] background_member;
  logic                host_waiting;
  logic                background_waiting;

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      host_member[job] = soft_open[job] && (job_class[job] == CLASS_HOST);
      background_member[job] = soft_open[job] && (job_class[job] != CLASS_HOST);
    end
  end

  assign host_waiting       = |host_member;
  assign background_waiting = |background_member;

  // cores that may take background work
  logic [NUM_SOFT-1:0] protectable;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      protectable[core] = 1'b0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if ((class_index != int'(CLASS_HOST)) && class_mask[core][class_index]) begin
          protectable[core] = core_enabled[core] && !core_draining[core];
        end
      end
    end
  end

  // share credit
  logic background_waiting_q;
  logic credit_positive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      background_waiting_q <= 1'b0;
    end else begin
      background_waiting_q <= background_waiting;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [17:0] credit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_SOFT-1:0] protectable_kept;
  logic [$clog2(NUM_SOFT + 1)-1:0] protect_limit;
  logic [NUM_SOFT-1:0] core_positive;
  logic [NUM_SOFT-1:0] core_positive_after_host;
  logic [NUM_SOFT-1:0] core_positive_after_background;
  logic [NUM_SOFT-1:0] background_runnable;

  kyl_sched_credit u_credit (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .soft_share                    (soft_share),
      .credit_window                 (credit_window),
      .iteration_done                (iteration_done),
      .iteration_host                (iteration_host),
      .background_waiting            (background_waiting_q),
      .background_runnable           (background_runnable),
      .protectable                   (protectable),
      .credit                        (credit),
      .credit_positive               (credit_positive),
      .protectable_kept              (protectable_kept),
      .protect_limit                 (protect_limit),
      .core_positive                 (core_positive),
      .core_positive_after_host      (core_positive_after_host),
      .core_positive_after_background(core_positive_after_background)
  );

  // core occupancy
  logic     [NUM_SOFT-1:0]              open;
  logic     [NUM_SOFT-1:0]              idle;
  logic     [NUM_SOFT-1:0]              has_free;
  ctx_idx_t [NUM_SOFT-1:0]              free_ctx;
  logic     [NUM_SOFT-1:0]              has_background;
  logic     [NUM_SOFT-1:0]              host_running;
  logic     [NUM_SOFT-1:0]              background_running;
  logic     [NUM_SOFT-1:0]              protect;

  logic     [NUM_SOFT-1:0][NUM_CTX-1:0] leaving;
  logic     [NUM_SOFT-1:0][NUM_CTX-1:0] ready;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      open[core]                = core_enabled[core] && !core_draining[core];
      idle[core]                = (taken[core] == '0);
      has_free[core]            = (taken[core] != '1);
      free_ctx[core]            = '0;
      has_background[core]      = 1'b0;
      host_running[core]        = 1'b0;
      background_running[core]  = 1'b0;
      background_runnable[core] = 1'b0;
      for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
        leaving[core][ctx] = taken[core][ctx] && (job_abort_mark[held_job[core][ctx]] ||
            (core_draining[core] && !held_host[core][ctx]));
        ready[core][ctx] = ((ctx_state[core][ctx] == CTX_LOADED) ||
            (ctx_state[core][ctx] == CTX_RUNNING) || (ctx_state[core][ctx] == CTX_SUSPENDED)) &&
            !leaving[core][ctx];
        if (!taken[core][ctx]) begin
          free_ctx[core] = ctx_idx_t'(ctx);
        end
        if (ctx_state[core][ctx] == CTX_RUNNING) begin
          host_running[core]       = held_host[core][ctx];
          background_running[core] = !held_host[core][ctx];
        end
        if (taken[core][ctx] && !held_host[core][ctx]) begin
          has_background[core] = 1'b1;
          if (ready[core][ctx]) begin
            background_runnable[core] = 1'b1;
          end
        end
      end
    end
  end

  // core credit after the pass that runs now
  logic [NUM_SOFT-1:0] credit_ahead;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      if (host_running[core]) begin
        credit_ahead[core] = core_positive_after_host[core];
      end else if (background_running[core]) begin
        credit_ahead[core] = core_positive_after_background[core];
      end else begin
        credit_ahead[core] = core_positive[core];
      end
    end
  end

  // protection of up to one core, two above half the share, within the protectable cores, while the
  // credit is positive
  // The grant is made before the placement of the same cycle, so a context freed beside the
  // candidate is not handed to a host job first, which under steady host load would leave every
  // background job unprotected.
  logic [NUM_SOFT-1:0] protect_allowed;
  logic [NUM_SOFT-1:0] protect_kept;
  logic [NUM_SOFT-1:0] protect_grant;
  logic [NUM_SOFT-1:0] protect_seen;

  always_comb begin
    int unsigned kept_count;
    int unsigned seen_count;
    int unsigned limit;
    limit = int'(protect_limit);
    kept_count = 0;
    for (int core = 0; core < NUM_SOFT; core++) begin
      protect_allowed[core] = credit_positive && !core_draining[core] && protectable_kept[core] &&
          background_runnable[core];
      protect_kept[core] = protect[core] && protect_allowed[core] && (kept_count < limit);
      if (protect_kept[core]) begin
        kept_count++;
      end
    end
    seen_count = kept_count;
    for (int core = 0; core < NUM_SOFT; core++) begin
      protect_grant[core] = !protect_kept[core] && protect_allowed[core] && (seen_count < limit);
      if (protect_grant[core]) begin
        seen_count++;
      end
    end
  end

  assign protect_seen = protect_kept | protect_grant;

  // host placement: idle core, unprotected background beside, host work only, protected core
  logic      [NUM_SOFT-1:0] host_fit;
  rank_e     [NUM_SOFT-1:0] host_rank;
  logic                     host_core_valid;
  soft_idx_t                host_core;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      host_fit[core] = open[core] && class_mask[core][CLASS_HOST] && has_free[core];
      if (idle[core]) begin
        host_rank[core] = RANK_IDLE;
      end else if (has_background[core]) begin
        host_rank[core] = (protect_seen[core] && credit_ahead[core]) ? RANK_PROTECTED :
            RANK_BACKGROUND;
      end else begin
        host_rank[core] = RANK_HOST;
      end
    end
  end

  always_comb begin
    host_core_valid = 1'b0;
    host_core       = '0;
    for (int core = NUM_SOFT - 1; core >= 0; core--) begin
      if (host_fit[core] && (!host_core_valid || (host_rank[core] <= host_rank[host_core]))) begin
        host_core_valid = 1'b1;
        host_core       = soft_idx_t'(core);
      end
    end
  end

  // background placement: a core with no background context, lowest number first
  logic      [   NUM_SOFT-1:0][NUM_CLASSES-1:0] background_pick;
  logic      [   NUM_SOFT-1:0]                  background_fit;
  logic      [   NUM_SOFT-1:0]                  pick_aged;
  logic      [   NUM_SOFT-1:0]                  aged_fit;
  logic      [   NUM_SOFT-1:0]                  background_candidate;
  logic                                         background_first;
  logic                                         background_core_valid;
  soft_idx_t                                    background_core;
  logic      [NUM_CLASSES-1:0]                  background_class;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      logic [NUM_CLASSES-1:0] allowed;
      allowed = class_mask[core] & fresh;
      for (int row = 0; row < NUM_CLASSES; row++) begin
        background_pick[core][row] = (row != int'(CLASS_HOST)) && allowed[row];
        for (int col = 1; col < NUM_CLASSES; col++) begin
          if ((col != row) && allowed[col] && !beats[row][col]) begin
            background_pick[core][row] = 1'b0;
          end
        end
      end
      pick_aged[core] = ((background_pick[core] & winner_aged) != '0);
      background_fit[core] = open[core] && has_free[core] && !has_background[core] &&
          (credit_positive || pick_aged[core] ||
           !(host_waiting && class_mask[core][CLASS_HOST])) && (background_pick[core] != '0);
    end
  end

  // an aged winner goes ahead of host work and takes its core first while the credit is not positive
  assign aged_fit = background_fit & pick_aged;
  assign background_first = credit_positive || (aged_fit != '0);
  assign background_candidate = (credit_positive || (aged_fit == '0)) ? background_fit : aged_fit;

  always_comb begin
    background_core_valid = 1'b0;
    background_core       = '0;
    for (int core = NUM_SOFT - 1; core >= 0; core--) begin
      if (background_candidate[core]) begin
        background_core_valid = 1'b1;
        background_core       = soft_idx_t'(core);
      end
    end
    background_class = background_pick[background_core];
  end

  // one pick per cycle; positive credit or an aged winner puts background work first
  logic host_go;
  logic background_go;

  assign host_go = fresh[CLASS_HOST] && host_core_valid &&
      !(background_first && background_core_valid);
  assign background_go = background_core_valid && !host_go;

  always_comb begin
    pick_valid = host_go || background_go;
    pick_core  = host_go ? host_core : background_core;
    pick_ctx   = free_ctx[pick_core];
    pick_job   = winner_job[CLASS_HOST];
    if (!host_go) begin
      pick_job = '0;
      for (int class_index = 1; class_index < NUM_CLASSES; class_index++) begin
        if (background_class[class_index]) begin
          pick_job = winner_job[class_index];
        end
      end
    end
  end

  // the dispatch leaves a register, a cycle after the pick and its record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_dispatch_valid <= 1'b0;
    end else begin
      soft_dispatch_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    soft_dispatch_job  <= pick_job;
    soft_dispatch_core <= pick_core;
    soft_dispatch_ctx  <= pick_ctx;
  end

  // records of picked contexts, and dispatch_pending from a flop written with them
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] placed_next;

  always_comb begin
    placed_next = placed;
    for (int core = 0; core < NUM_SOFT; core++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (pick_valid && (pick_core == soft_idx_t'(core)) && (pick_ctx == ctx_idx_t'(ctx))) begin
          placed_next[core][ctx] = 1'b1;
        end else if (llr_pending[core][ctx] || loaded[core][ctx]) begin
          placed_next[core][ctx] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed           <= '0;
      placed_job       <= '0;
      placed_host      <= '0;
      dispatch_pending <= '0;
    end else begin
      placed <= placed_next;
      for (int core = 0; core < NUM_SOFT; core++) begin
        dispatch_pending[core] <= (placed_next[core] != '0);
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          if (pick_valid && (pick_core == soft_idx_t'(core)) && (pick_ctx == ctx_idx_t'(ctx)))
          begin
            placed_job[core][ctx]  <= pick_job;
            placed_host[core][ctx] <= host_go;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      protect <= '0;
    end else begin
      protect <= protect_seen;
    end
  end

  // a protected core goes on with background work while both credits allow it
  logic [NUM_SOFT-1:0] background_turn;

  assign background_turn = protect & credit_ahead & {NUM_SOFT{credit_positive}} &
      background_runnable;

  // switches, yields and cancels
  kyl_sched_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_state       (ctx_state),
      .taken           (taken),
      .held_host       (held_host),
      .leaving         (leaving),
      .ready           (ready),
      .background_turn (background_turn),
      .switch_valid    (switch_valid),
      .switch_ctx      (switch_ctx),
      .yield_valid     (yield_valid),
      .yield_ctx       (yield_ctx),
      .cancel_req_valid(cancel_req_valid),
      .cancel_req_core (cancel_req_core),
      .cancel_req_ctx  (cancel_req_ctx)
  );

`ifndef SYNTHESIS
  // a job held by a context is never elected nor dispatched
  function automatic logic held_by_core(job_id_t job);
    held_by_core = 1'b0;
    for (int core = 0; core < NUM_SOFT; core++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if ((ctx_state[core][ctx] inside {CTX_LOADING, CTX_LOADED, CTX_RUNNING, CTX_SUSPENDED}) &&
            (ctx_job[core][ctx] == job)) begin
          held_by_core = 1'b1;
        end
      end
    end
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !held_by_core(
      pick_job
  ))
  else $error("kyl_sched_soft: job %0d picked while a context holds it", pick_job);

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class_checks
    assert property (@(posedge clk) disable iff (!rst_n) fresh[class_index] |-> !held_by_core(
        winner_job[class_index]
    ))
    else
      $error("kyl_sched_soft: job %0d elected while a context holds it", winner_job[class_index]);
  end

  // the kept vector is the decode of the dispatch records
  logic [NUM_JOBS-1:0] in_flight_decoded;

  always_comb begin
    in_flight_decoded = '0;
    for (int core = 0; core < NUM_SOFT; core++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (placed[core][ctx]) begin
          in_flight_decoded[placed_job[core][ctx]] = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_flight == in_flight_decoded)
  else $error("kyl_sched_soft: jobs in flight out of step with the dispatch records");

  // a dispatch names an eligible job of an allowed class, a free context and an open core
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |-> soft_eligible[pick_job] && !in_flight[pick_job] &&
    class_mask[pick_core][job_class[pick_job]] && open[pick_core] &&
    !taken[pick_core][pick_ctx])
  else
    $error(
        "kyl_sched_soft: pick of job %0d for core %0d context %0d breaks a placement rule",
        pick_job,
        pick_core,
        pick_ctx
    );

  // host work first on every core that may take it while the credit is not positive, unless the
  // background winner is aged
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && (job_class[pick_job] != CLASS_HOST) && !credit_positive &&
    class_mask[pick_core][CLASS_HOST] |-> !host_waiting ||
    ((background_class & winner_aged) != '0))
  else
    $error(
        "kyl_sched_soft: background job %0d placed on core %0d while host work waits",
        pick_job,
        pick_core
    );

  // host contexts of a core run in the order of their placement
  ctx_idx_t [NUM_SOFT-1:0] placed_first;
  ctx_idx_t [NUM_SOFT-1:0] placed_second;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_first <= '0;
    end else if (pick_valid) begin
      placed_first[pick_core] <= ctx_idx_t'(NUM_CTX - 1 - int'(pick_ctx));
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      placed_second[core] = ctx_idx_t'(NUM_CTX - 1 - int'(placed_first[core]));
    end
  end

  // no more protected cores than the share and the masks allow, one background context per core
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      protect_seen
  ) <= int'(protect_limit))
  else
    $error(
        "kyl_sched_soft: %0d cores protected with a limit of %0d",
        $countones(
            protect_seen
        ),
        protect_limit
    );

  assert property (@(posedge clk) disable iff (!rst_n) (protect_seen & ~protectable_kept) == '0)
  else $error("kyl_sched_soft: a core protected that may not take background work");

  // an aged winner that fits a core is placed ahead of host work
  assert property (@(posedge clk) disable iff (!rst_n) (aged_fit != '0) |->
    pick_valid && (job_class[pick_job] != CLASS_HOST) &&
    (credit_positive ? background_fit[pick_core] : aged_fit[pick_core]))
  else $error("kyl_sched_soft: aged background winner not placed");

  assert property (@(posedge clk) disable iff (!rst_n) (protect != '0) |-> credit_positive || $past(
      credit_positive
  ))
  else $error("kyl_sched_soft: protection held without credit");

  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_core_checks
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        taken[core] & ~held_host[core]
    ) <= 1)
    else $error("kyl_sched_soft: core %0d holds two background contexts", core);

    assert property (@(posedge clk) disable iff (!rst_n) protect[core] |-> has_background[core])
    else $error("kyl_sched_soft: core %0d protected with no background context", core);

    assert property (@(posedge clk) disable iff (!rst_n)
      ((taken[core] & held_host[core]) == '1) &&
      (ctx_state[core][placed_second[core]] == CTX_RUNNING) |->
      (ctx_state[core][placed_first[core]] == CTX_UNLOADING))
    else
      $error(
          "kyl_sched_soft: core %0d runs host context %0d ahead of context %0d, placed before it",
          core,
          placed_second[core],
          placed_first[core]
      );

    for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
      // the generator and the core show a dispatched job as recorded
      assert property (@(posedge clk) disable iff (!rst_n)
        placed[core][ctx] && loaded[core][ctx] |->
        (ctx_job[core][ctx] == placed_job[core][ctx]) &&
        (ctx_host[core][ctx] == placed_host[core][ctx]))
      else $error("kyl_sched_soft: core %0d context %0d loaded another job", core, ctx);
    end
  end

  // switch requests and protection at the preemption points
  logic [NUM_SOFT-1:0] background_chosen;

  assign background_chosen = protect & {NUM_SOFT{credit_positive}} & credit_ahead;

  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_switch_checks
    for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
      localparam int unsigned OTHER = NUM_CTX - 1 - ctx;

      assert property (@(posedge clk) disable iff (!rst_n)
        taken[core][ctx] && held_host[core][ctx] && (ctx_state[core][ctx] != CTX_RUNNING) &&
        (ctx_state[core][ctx] != CTX_UNLOADING) && taken[core][OTHER] &&
        !held_host[core][OTHER] && (ctx_state[core][OTHER] != CTX_UNLOADING) &&
        !(background_chosen[core] && ready[core][OTHER]) |=>
        switch_valid[core] && (switch_ctx[core] == ctx_idx_t'(ctx)))
      else $error("kyl_sched_soft: core %0d not switched to its host context %0d", core, ctx);

      assert property (@(posedge clk) disable iff (!rst_n)
        taken[core][ctx] && !held_host[core][ctx] && background_chosen[core] && ready[core][ctx] &&
        taken[core][OTHER] && held_host[core][OTHER] &&
        (ctx_state[core][OTHER] != CTX_UNLOADING) |=>
        switch_valid[core] && (switch_ctx[core] == ctx_idx_t'(ctx)))
      else
        $error(
            "kyl_sched_soft: core %0d not switched to its chosen background context %0d", core, ctx
        );

      assert property (@(posedge clk) disable iff (!rst_n)
        taken[core][ctx] && !held_host[core][ctx] &&
        !(background_chosen[core] && ready[core][ctx]) |=>
        !(switch_valid[core] && (switch_ctx[core] == ctx_idx_t'(ctx))))
      else
        $error("kyl_sched_soft: core %0d switched to background context %0d not chosen", core, ctx);
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      !(credit_positive && !core_draining[core] && background_runnable[core]) |=> !protect[core])
    else $error("kyl_sched_soft: core %0d protected without credit or runnable background", core);
  end
  // A context gets no second dispatch before the generator or the core shows the first. Counted
  // from the dispatch at the port, apart from the records.
  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_context_checks
    for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
      logic awaiting;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          awaiting <= 1'b0;
        end else if (soft_dispatch_valid && (soft_dispatch_core == soft_idx_t'(core)) &&
                     (soft_dispatch_ctx == ctx_idx_t'(ctx))) begin
          awaiting <= 1'b1;
        end else if (llr_pending[core][ctx] || (ctx_state[core][ctx] != CTX_FREE)) begin
          awaiting <= 1'b0;
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n)
        soft_dispatch_valid && (soft_dispatch_core == soft_idx_t'(core)) &&
        (soft_dispatch_ctx == ctx_idx_t'(ctx)) |-> !awaiting)
      else
        $error("kyl_sched_soft: second dispatch to core %0d context %0d before its first load",
               core, ctx);
    end
  end

  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_pending_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_pending[core] == (placed[core] != '0))
    else $error("kyl_sched_soft: dispatch_pending of core %0d out of step with its records", core);
  end

  // the register holds the pick of the cycle before
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_dispatch_valid |-> in_flight[soft_dispatch_job])
  else $error("kyl_sched_soft: dispatch of job %0d with no record", soft_dispatch_job);
`endif

endmodule
