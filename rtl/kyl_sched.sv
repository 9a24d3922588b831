module kyl_sched
  import kyl_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // election vectors of the job table
    input  stamp_t                                        now,
    input  logic       [   NUM_JOBS-1:0]                  hard_eligible,
    input  job_class_e [   NUM_JOBS-1:0]                  job_class,
    input  stamp_t     [   NUM_JOBS-1:0]                  job_deadline,
    input  stamp_t     [   NUM_JOBS-1:0]                  job_since,
    input  logic       [   NUM_JOBS-1:0]                  soft_eligible,
    input  logic       [   NUM_JOBS-1:0]                  job_abort_mark,
    // current scheduling table
    input  logic       [NUM_CLASSES-1:0][            7:0] class_weight,
    input  logic       [            3:0]                  aging_shift,
    input  logic       [  NUM_CORES-1:0][NUM_CLASSES-1:0] class_mask,
    input  logic       [            7:0]                  soft_share,
    input  logic       [            7:0]                  credit_window,
    // core state from the configuration manager; hard drains need only the enable
    input  logic       [  NUM_CORES-1:0]                  core_enabled,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [  NUM_CORES-1:0]                  core_draining,
    /* verilator lint_on UNUSEDSIGNAL */
    // hard cores
    input  logic       [   NUM_HARD-1:0]                  core_free,
    input  logic       [   NUM_HARD-1:0]                  core_load_start,
    // soft cores and the generator
    input  ctx_state_e [   NUM_SOFT-1:0][    NUM_CTX-1:0] ctx_state,
    input  job_id_t    [   NUM_SOFT-1:0][    NUM_CTX-1:0] ctx_job,
    input  logic       [   NUM_SOFT-1:0][    NUM_CTX-1:0] ctx_host,
    input  logic       [   NUM_SOFT-1:0]                  iteration_done,
    input  logic       [   NUM_SOFT-1:0]                  iteration_host,
    input  logic       [   NUM_SOFT-1:0][    NUM_CTX-1:0] llr_pending,
    // hard dispatch, always taken by the job table
    output logic                                          hard_dispatch_valid,
    output job_id_t                                       hard_dispatch_job,
    output hcore_id_t                                     hard_dispatch_core,
    // soft dispatch, always taken by the job table
    output logic                                          soft_dispatch_valid,
    output job_id_t                                       soft_dispatch_job,
    output soft_idx_t                                     soft_dispatch_core,
    output ctx_idx_t                                      soft_dispatch_ctx,
    // control of the soft cores and the generator
    output logic       [   NUM_SOFT-1:0]                  switch_valid,
    output ctx_idx_t   [   NUM_SOFT-1:0]                  switch_ctx,
    output logic       [   NUM_SOFT-1:0]                  yield_valid,
    output ctx_idx_t   [   NUM_SOFT-1:0]                  yield_ctx,
    output logic                                          cancel_req_valid,
    output soft_idx_t                                     cancel_req_core,
    output ctx_idx_t                                      cancel_req_ctx,
    // a dispatch not yet seen at its core, its loader or the generator
    output logic       [  NUM_CORES-1:0]                  dispatch_pending
);

  typedef enum logic [1:0] {
    CORE_IDLE    = 2'd0,
    CORE_PENDING = 2'd1
  } core_state_e;

  // hard-pool election
  logic    [NUM_CLASSES-1:0]                  winner_valid;
  job_id_t [NUM_CLASSES-1:0]                  winner_job;
  logic    [NUM_CLASSES-1:0][   NUM_JOBS-1:0] winner_onehot;
  logic    [NUM_CLASSES-1:0]                  winner_in_class;
  logic    [NUM_CLASSES-1:0][NUM_CLASSES-1:0] beats;

  // the age limit is a soft-pool rule
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NUM_CLASSES-1:0]                  winner_aged;
  /* verilator lint_on UNUSEDSIGNAL */

  // The dispatch leaves a register and reaches the job table a cycle after the pick, so the
  // eligibility bit of a picked job falls two cycles after it. The job of the register is kept out
  // of the trees and the pick in between.
  logic [NUM_JOBS-1:0] in_flight;
  logic [NUM_JOBS-1:0] hard_open;

  assign hard_open = hard_eligible & ~in_flight;

  kyl_sched_elect u_hard_elect (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .eligible       (hard_open),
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

  // winners that have not left the ready state since the election
  logic [NUM_CLASSES-1:0] fresh;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      fresh[class_index] = winner_valid[class_index] &&
          ((hard_open & winner_onehot[class_index]) != '0) && winner_in_class[class_index];
    end
  end

  // eligible host work this cycle, exact rather than counted so a stale winner never hides it
  logic [NUM_JOBS-1:0] host_member;
  logic                host_waiting;

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      host_member[job] = hard_open[job] && (job_class[job] == CLASS_HOST);
    end
  end

  assign host_waiting = |host_member;

  // choice of every free core
  core_state_e [NUM_HARD-1:0]                  core_state;
  logic        [NUM_HARD-1:0]                  core_available;
  logic        [NUM_HARD-1:0]                  host_first;
  logic        [NUM_HARD-1:0][NUM_CLASSES-1:0] pick;
  logic        [NUM_HARD-1:0]                  core_takes;

  always_comb begin
    for (int core = 0; core < NUM_HARD; core++) begin
      logic [NUM_CLASSES-1:0] allowed;
      core_available[core] = core_free[core] && core_enabled[core] &&
          (core_state[core] == CORE_IDLE);
      allowed = class_mask[core] & fresh;
      host_first[core] = class_mask[core][CLASS_HOST] && host_waiting;
      pick[core] = '0;
      if (host_first[core]) begin
        pick[core][CLASS_HOST] = fresh[CLASS_HOST];
      end else begin
        for (int row = 1; row < NUM_CLASSES; row++) begin
          pick[core][row] = allowed[row];
          for (int col = 1; col < NUM_CLASSES; col++) begin
            if ((col != row) && allowed[col] && !beats[row][col]) begin
              pick[core][row] = 1'b0;
            end
          end
        end
      end
      core_takes[core] = core_available[core] && (pick[core] != '0);
    end
  end

  // lowest free core first, one pick per cycle
  logic                   pick_valid;
  hcore_id_t              pick_core;
  job_id_t                pick_job;
  logic [NUM_CLASSES-1:0] pick_class;

  always_comb begin
    pick_valid = 1'b0;
    pick_core  = '0;
    pick_class = '0;
    for (int core = NUM_HARD - 1; core >= 0; core--) begin
      if (core_takes[core]) begin
        pick_valid = 1'b1;
        pick_core  = hcore_id_t'(core);
        pick_class = pick[core];
      end
    end
    pick_job = '0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (pick_class[class_index]) begin
        pick_job = winner_job[class_index];
      end
    end
  end

  // Dispatch register, and the picked job's one-hot bit selected behind flops of every class's
  // one-hot id and of the picked class, so that the pick does not fan out to every job.
  logic [NUM_CLASSES-1:0][NUM_JOBS-1:0] flight_onehot;
  logic [NUM_CLASSES-1:0]               flight_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_dispatch_valid <= 1'b0;
      flight_class        <= '0;
    end else begin
      hard_dispatch_valid <= pick_valid;
      flight_class        <= pick_class;
    end
  end

  always_ff @(posedge clk) begin
    flight_onehot <= winner_onehot;
  end

  always_comb begin
    in_flight = '0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (flight_class[class_index]) begin
        in_flight = flight_onehot[class_index];
      end
    end
  end

  always_ff @(posedge clk) begin
    hard_dispatch_core <= pick_core;
    hard_dispatch_job  <= pick_job;
  end

  // Taken from the pick to load start. The start comes a cycle after the first beat, when
  // core_free already counts the buffer, also for a load of one beat that leaves the other free.
  logic [NUM_HARD-1:0] hard_pending;

  for (genvar core = 0; core < NUM_HARD; core++) begin : g_core
    logic dispatched;

    assign dispatched = pick_valid && (pick_core == hcore_id_t'(core));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        core_state[core] <= CORE_IDLE;
      end else begin
        case (core_state[core])
          CORE_IDLE: begin
            if (dispatched) begin
              core_state[core] <= CORE_PENDING;
            end
          end
          CORE_PENDING: begin
            if (core_load_start[core]) begin
              core_state[core] <= CORE_IDLE;
            end
          end
          default: begin
            core_state[core] <= CORE_IDLE;
          end
        endcase
      end
    end

    // dispatch_pending leaves a flop written with the state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hard_pending[core] <= 1'b0;
      end else if (core_state[core] == CORE_IDLE) begin
        hard_pending[core] <= dispatched;
      end else begin
        hard_pending[core] <= (core_state[core] == CORE_PENDING) && !core_load_start[core];
      end
    end
  end

  // soft pool
  logic [NUM_SOFT-1:0] soft_pending;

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
      .class_mask         (class_mask[NUM_CORES-1:NUM_HARD]),
      .soft_share         (soft_share),
      .credit_window      (credit_window),
      .core_enabled       (core_enabled[NUM_CORES-1:NUM_HARD]),
      .core_draining      (core_draining[NUM_CORES-1:NUM_HARD]),
      .ctx_state          (ctx_state),
      .ctx_job            (ctx_job),
      .ctx_host           (ctx_host),
      .iteration_done     (iteration_done),
      .iteration_host     (iteration_host),
      .llr_pending        (llr_pending),
      .soft_dispatch_valid(soft_dispatch_valid),
      .soft_dispatch_job  (soft_dispatch_job),
      .soft_dispatch_core (soft_dispatch_core),
      .soft_dispatch_ctx  (soft_dispatch_ctx),
      .dispatch_pending   (soft_pending),
      .switch_valid       (switch_valid),
      .switch_ctx         (switch_ctx),
      .yield_valid        (yield_valid),
      .yield_ctx          (yield_ctx),
      .cancel_req_valid   (cancel_req_valid),
      .cancel_req_core    (cancel_req_core),
      .cancel_req_ctx     (cancel_req_ctx)
  );

  always_comb begin
    dispatch_pending[NUM_HARD-1:0] = hard_pending;
    dispatch_pending[NUM_CORES-1:NUM_HARD] = soft_pending;
  end

`ifndef SYNTHESIS
  // host work has strict priority on every core that may take it
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && (job_class[pick_job] != CLASS_HOST) && class_mask[pick_core][CLASS_HOST] |->
    !host_waiting)
  else $error("kyl_sched: background job %0d picked for core %0d while host work waits", pick_job,
              pick_core);

  // a pick names an eligible job not yet dispatched, an allowed class and a free core
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |-> hard_eligible[pick_job] && !in_flight[pick_job] &&
    class_mask[pick_core][job_class[pick_job]] && core_available[pick_core])
  else
    $error(
        "kyl_sched: pick of job %0d for core %0d breaks eligibility, mask or freedom",
        pick_job,
        pick_core
    );

  // the lowest free core that can take work is served
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |-> (core_takes & ((NUM_HARD)'(1) << pick_core) - 1'b1) == '0)
  else $error("kyl_sched: core %0d served ahead of a lower free core", pick_core);

  // the register holds the pick of the cycle before, and its job is kept out of the next pick
  assert property (@(posedge clk) disable iff (!rst_n)
    hard_dispatch_valid |-> in_flight == (NUM_JOBS'(1) << hard_dispatch_job))
  else $error("kyl_sched: dispatch of job %0d out of step with its in-flight bit",
              hard_dispatch_job);
  assert property (@(posedge clk) disable iff (!rst_n) !hard_dispatch_valid |-> in_flight == '0)
  else $error("kyl_sched: in-flight bit with no dispatch");

  // a job is never dispatched in two consecutive cycles
  assert property (@(posedge clk) disable iff (!rst_n)
    hard_dispatch_valid ##1 hard_dispatch_valid |-> hard_dispatch_job != $past(
      hard_dispatch_job
  ))
  else $error("kyl_sched: job %0d dispatched twice", hard_dispatch_job);

  // A buffer gets no second dispatch before the core shows the first load. Counted from the
  // dispatch at the port to its load start, apart from the state.
  for (genvar core = 0; core < NUM_HARD; core++) begin : g_core_checks
    logic awaiting;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        awaiting <= 1'b0;
      end else if (hard_dispatch_valid && (hard_dispatch_core == hcore_id_t'(core))) begin
        awaiting <= 1'b1;
      end else if (core_load_start[core]) begin
        awaiting <= 1'b0;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      hard_dispatch_valid && (hard_dispatch_core == hcore_id_t'(core)) |-> !awaiting)
    else $error("kyl_sched: second dispatch to core %0d before its first load is seen", core);

    assert property (@(posedge clk) disable iff (!rst_n)
      hard_pending[core] == (core_state[core] == CORE_PENDING))
    else $error("kyl_sched: dispatch_pending of core %0d out of step with its state", core);

    // load starts only follow a dispatch
    assert property (@(posedge clk) disable iff (!rst_n)
      core_load_start[core] |-> core_state[core] == CORE_PENDING)
    else $error("kyl_sched: load start on core %0d with no dispatch pending", core);
  end

  // one pick per core
  for (genvar core = 0; core < NUM_HARD; core++) begin : g_pick_checks
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick[core]))
    else $error("kyl_sched: core %0d picks two classes", core);
  end
`endif

endmodule
