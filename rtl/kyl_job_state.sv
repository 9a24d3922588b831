module kyl_job_state
  import kyl_pkg::*;
  import kyl_job_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  stamp_t                    now,
    // admission
    input  logic                      submit_valid,
    input  job_id_t                   submit_job,
    input  job_class_e                submit_class,
    // hard and soft dispatch
    input  logic                      dispatch_valid,
    input  job_id_t                   dispatch_job,
    input  logic                      soft_dispatch_valid,
    input  job_id_t                   soft_dispatch_job,
    // abort request, taken in the cycle it is seen
    input  logic                      abort_valid,
    input  job_id_t                   abort_job,
    output logic                      abort_live,
    output logic                      abort_wake,
    // write-back of the payload pipeline
    input  logic                      update_valid,
    input  job_id_t                   update_job,
    input  job_state_e                update_state,
    input  stamp_t                    update_since,
    input  logic                      deadline_valid,
    input  job_id_t                   deadline_job,
    input  stamp_t                    deadline,
    // completion taken by the queue
    input  logic                      free_valid,
    input  job_id_t                   free_job,
    // per job
    output job_state_e [NUM_JOBS-1:0] job_state,
    output logic       [NUM_JOBS-1:0] job_live,
    output logic       [NUM_JOBS-1:0] job_aborted,
    output logic       [NUM_JOBS-1:0] hard_eligible,
    output logic       [NUM_JOBS-1:0] soft_eligible,
    output job_class_e [NUM_JOBS-1:0] job_class,
    output stamp_t     [NUM_JOBS-1:0] job_deadline,
    output stamp_t     [NUM_JOBS-1:0] job_since
);

  // abort decision, a dispatch in the same cycle stands
  logic abort_dispatched;
  logic abort_waiting;

  assign abort_live = job_live[abort_job];
  assign abort_dispatched = (dispatch_valid && (dispatch_job == abort_job)) ||
      (soft_dispatch_valid && (soft_dispatch_job == abort_job));
  assign abort_waiting = (job_state[abort_job] == JOB_READY) ||
      (job_state[abort_job] == JOB_SOFT_READY);
  assign abort_wake = abort_valid && abort_waiting && !abort_dispatched;

  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_job
    logic submit_hit;
    logic dispatch_hit;
    logic soft_dispatch_hit;
    logic abort_hit;
    logic wake_hit;
    logic update_hit;
    logic deadline_hit;
    logic free_hit;
    logic abort_stamp_hit;

    assign submit_hit = submit_valid && (submit_job == job_id_t'(job));
    assign dispatch_hit = dispatch_valid && (dispatch_job == job_id_t'(job));
    assign soft_dispatch_hit = soft_dispatch_valid && (soft_dispatch_job == job_id_t'(job));
    assign abort_hit = abort_valid && (abort_job == job_id_t'(job));
    // A waiting job takes the abort from its own state, as its since stamp does, and without the
    // dispatch term: a dispatch of the same job comes first in the update below, so the late
    // dispatch ids reach the state only through their own decode.
    assign wake_hit = abort_stamp_hit;
    assign update_hit = update_valid && (update_job == job_id_t'(job));
    assign deadline_hit = deadline_valid && (deadline_job == job_id_t'(job));
    assign free_hit = free_valid && (free_job == job_id_t'(job));

    assign job_live[job] = (job_state[job] != JOB_FREE);

    // A dispatch may also reach a job that an abort of the cycle before took out of its ready
    // state, and it stands. The eligibility bits are flops written with the state, so the
    // scheduler reads them with no logic in front.
    job_state_e state_next;

    always_comb begin
      state_next = job_state[job];
      if (free_hit) begin
        state_next = JOB_FREE;
      end else if (submit_hit) begin
        state_next = JOB_QUEUED;
      end else if (update_hit) begin
        state_next = update_state;
      end else if (dispatch_hit) begin
        state_next = JOB_CORE;
      end else if (soft_dispatch_hit) begin
        state_next = JOB_SOFT;
      end else if (wake_hit) begin
        state_next = JOB_ABORTING;
      end
    end

    // state, eligibility and abort mark
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_state[job]     <= JOB_FREE;
        hard_eligible[job] <= 1'b0;
        soft_eligible[job] <= 1'b0;
        job_aborted[job]   <= 1'b0;
      end else begin
        job_state[job]     <= state_next;
        hard_eligible[job] <= (state_next == JOB_READY);
        soft_eligible[job] <= (state_next == JOB_SOFT_READY);

        if (free_hit || submit_hit) begin
          job_aborted[job] <= 1'b0;
        end else if (abort_hit && job_live[job]) begin
          job_aborted[job] <= 1'b1;
        end
      end
    end

    // election fields, read only while the job is ready
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_class[job] <= CLASS_HOST;
      end else if (submit_hit) begin
        job_class[job] <= submit_class;
      end
    end

    always_ff @(posedge clk) begin
      if (deadline_hit) begin
        job_deadline[job] <= deadline;
      end
    end

    // since holds the abort time once an abort takes the job out of an eligible state
    // An abort of a waiting job writes now even if the job is dispatched in the same cycle, which
    // keeps the dispatch decision off these registers. That dispatch carries the same cycle.
    assign abort_stamp_hit = abort_hit &&
        ((job_state[job] == JOB_READY) || (job_state[job] == JOB_SOFT_READY));

    always_ff @(posedge clk) begin
      if (abort_stamp_hit) begin
        job_since[job] <= now;
      end else if (update_hit && ((update_state == JOB_READY) || (update_state == JOB_SOFT_READY)))
      begin
        job_since[job] <= update_since;
      end
    end
  end

`ifndef SYNTHESIS
  // one owner of a state change per job and cycle
  assert property (@(posedge clk) disable iff (!rst_n)
    submit_valid |-> job_state[submit_job] == JOB_FREE)
  else $error("kyl_job_state: submission of live job %0d", submit_job);

  // a dispatch finds its job ready, or aborting since the cycle before
  logic    woken;
  job_id_t woken_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      woken <= 1'b0;
    end else begin
      woken <= abort_wake;
    end
  end

  always_ff @(posedge clk) begin
    woken_job <= abort_job;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_valid |-> (job_state[dispatch_job] == JOB_READY) ||
    ((job_state[dispatch_job] == JOB_ABORTING) && woken && (woken_job == dispatch_job)))
  else $error("kyl_job_state: dispatch of job %0d that is not ready", dispatch_job);

  assert property (@(posedge clk) disable iff (!rst_n)
    soft_dispatch_valid |-> (job_state[soft_dispatch_job] == JOB_SOFT_READY) ||
    ((job_state[soft_dispatch_job] == JOB_ABORTING) && woken && (woken_job == soft_dispatch_job)))
  else $error("kyl_job_state: soft dispatch of job %0d that is not soft-ready", soft_dispatch_job);

  // the eligibility flops follow the state
  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_eligible_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      (hard_eligible[job] == (job_state[job] == JOB_READY)) &&
      (soft_eligible[job] == (job_state[job] == JOB_SOFT_READY)))
    else $error("kyl_job_state: eligibility of job %0d out of step with its state", job);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_valid && soft_dispatch_valid |-> dispatch_job != soft_dispatch_job)
  else $error("kyl_job_state: job %0d dispatched to both pools", dispatch_job);

  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> job_state[free_job] == JOB_DONE)
  else $error("kyl_job_state: free of job %0d that is not done", free_job);

  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && dispatch_valid |-> update_job != dispatch_job)
  else $error("kyl_job_state: write-back and dispatch meet on job %0d", update_job);

  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && soft_dispatch_valid |-> update_job != soft_dispatch_job)
  else $error("kyl_job_state: write-back and soft dispatch meet on job %0d", update_job);

  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && free_valid |-> update_job != free_job)
  else $error("kyl_job_state: write-back and free meet on job %0d", update_job);

  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid |-> job_state[update_job] != JOB_FREE && job_state[update_job] != JOB_READY &&
    job_state[update_job] != JOB_SOFT_READY)
  else
    $error(
        "kyl_job_state: write-back to job %0d in state %s", update_job, job_state[update_job].name()
    );

  assert property (@(posedge clk) disable iff (!rst_n)
    abort_wake |-> !(update_valid && update_job == abort_job))
  else $error("kyl_job_state: abort and write-back meet on ready job %0d", abort_job);
`endif

endmodule
