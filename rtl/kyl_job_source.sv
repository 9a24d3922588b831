module kyl_job_source
  import kyl_pkg::*;
  import kyl_job_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  stamp_t                          now,
    input  logic                            submit_hold,
    // room in the output queues
    input  logic                            cpl_room,
    input  logic                            read_room,
    input  logic                            launch_room,
    input  logic                            soft_launch_room,
    input  logic                            release_room,
    // dispatches, always taken
    input  logic                            hard_dispatch_valid,
    input  job_id_t                         hard_dispatch_job,
    input  hcore_id_t                       hard_dispatch_core,
    input  logic                            soft_dispatch_valid,
    input  job_id_t                         soft_dispatch_job,
    input  soft_idx_t                       soft_dispatch_core,
    input  ctx_idx_t                        soft_dispatch_ctx,
    // aborted eligible jobs and jobs due to read
    input  logic                            abort_wake,
    input  job_id_t                         abort_job,
    input  stamp_t           [NUM_JOBS-1:0] job_since,
    input  logic                            queue_push,
    input  read_entry_t                     queue_entry,
    output retry_lookup_t                   queue_lookup,
    // unit events
    input  logic                            read_done_valid,
    output logic                            read_done_ready,
    input  kyl_read_done_t                  read_done,
    input  logic                            out_done_valid,
    output logic                            out_done_ready,
    input  kyl_out_done_t                   out_done,
    input  logic                            llr_return_valid,
    output logic                            llr_return_ready,
    input  kyl_soft_return_t                llr_return,
    input  logic             [NUM_SOFT-1:0] soft_result_valid,
    output logic             [NUM_SOFT-1:0] soft_result_ready,
    input  kyl_dec_result_t  [NUM_SOFT-1:0] soft_result,
    input  logic             [NUM_SOFT-1:0] soft_return_valid,
    output logic             [NUM_SOFT-1:0] soft_return_ready,
    input  kyl_soft_return_t [NUM_SOFT-1:0] soft_return,
    input  logic             [NUM_HARD-1:0] hard_result_valid,
    output logic             [NUM_HARD-1:0] hard_result_ready,
    input  kyl_dec_result_t  [NUM_HARD-1:0] hard_result,
    // the granted event, without the submission fields
    output logic                            issue,
    output job_event_t                      event_data
);

  localparam int unsigned SRC_DISPATCH = 0;
  localparam int unsigned SRC_SOFT_DISPATCH = 1;
  localparam int unsigned SRC_ABORT = 2;
  localparam int unsigned SRC_READ = 3;
  localparam int unsigned SRC_READ_DONE = 4;
  localparam int unsigned SRC_OUT_DONE = 5;
  localparam int unsigned SRC_LLR_RETURN = 6;
  localparam int unsigned SRC_SOFT_RESULT = 7;
  localparam int unsigned SRC_SOFT_RETURN = SRC_SOFT_RESULT + NUM_SOFT;
  localparam int unsigned SRC_RESULT = SRC_SOFT_RETURN + NUM_SOFT;
  localparam int unsigned NUM_SOURCES = SRC_RESULT + NUM_HARD;
  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);
  localparam int unsigned DISPATCH_DEPTH = 8;
  localparam int unsigned SOFT_DISPATCH_DEPTH = NUM_SOFT * NUM_CTX;
  localparam int unsigned DISPATCH_LEVEL_W = $clog2(DISPATCH_DEPTH + 1);
  localparam int unsigned SOFT_DISPATCH_LEVEL_W = $clog2(SOFT_DISPATCH_DEPTH + 1);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(NUM_JOBS + 1);
  // two entries take a beat in every cycle, which steps without data need at out_done
  localparam int unsigned SLICE_DEPTH = 2;

  typedef struct packed {
    job_id_t   job;
    hcore_id_t core;
    stamp_t    taken;
  } dispatch_t;

  typedef struct packed {
    job_id_t   job;
    soft_idx_t core;
    ctx_idx_t  ctx;
    stamp_t    taken;
  } soft_dispatch_t;

  // levels and push readies of queues sized never to fill feed only the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     DISPATCH_LEVEL_W-1:0] dispatch_level;
  logic      [SOFT_DISPATCH_LEVEL_W-1:0] soft_dispatch_level;
  logic      [        QUEUE_LEVEL_W-1:0] abort_level;
  logic      [        QUEUE_LEVEL_W-1:0] queue_level;
  logic                                  dispatch_push_ready;
  logic                                  soft_dispatch_push_ready;
  logic                                  abort_push_ready;
  logic                                  queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // hard dispatch queue, at most one entry per pending hard core
  logic                                  dispatch_valid;
  logic                                  dispatch_ready;
  dispatch_t                             dispatch_head;

  kyl_fifo #(
      .T    (dispatch_t),
      .DEPTH(DISPATCH_DEPTH)
  ) u_dispatch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(hard_dispatch_valid),
      .push_ready(dispatch_push_ready),
      .push_data ('{job: hard_dispatch_job, core: hard_dispatch_core, taken: now}),
      .pop_valid (dispatch_valid),
      .pop_ready (dispatch_ready),
      .pop_data  (dispatch_head),
      .level     (dispatch_level)
  );

  // soft dispatch queue, at most one entry per soft context
  soft_dispatch_t soft_dispatch_push;
  logic           soft_dispatch_pop_valid;
  logic           soft_dispatch_pop_ready;
  soft_dispatch_t soft_dispatch_head;

  assign soft_dispatch_push = '{
          job: soft_dispatch_job,
          core: soft_dispatch_core,
          ctx: soft_dispatch_ctx,
          taken: now
      };

  kyl_fifo #(
      .T    (soft_dispatch_t),
      .DEPTH(SOFT_DISPATCH_DEPTH)
  ) u_soft_dispatch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(soft_dispatch_valid),
      .push_ready(soft_dispatch_push_ready),
      .push_data (soft_dispatch_push),
      .pop_valid (soft_dispatch_pop_valid),
      .pop_ready (soft_dispatch_pop_ready),
      .pop_data  (soft_dispatch_head),
      .level     (soft_dispatch_level)
  );

  // Aborted eligible jobs, each at most once. An abort waits a cycle in a register before its
  // queue, because the scheduler may have picked the job in the abort's cycle, and that dispatch
  // arrives here one cycle later. Such a dispatch stands and the abort leaves the register.
  logic    abort_valid;
  logic    abort_ready;
  job_id_t abort_head;
  logic    staged_wake;
  job_id_t staged_job;
  logic    staged_dispatched;
  logic    staged_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_wake <= 1'b0;
    end else begin
      staged_wake <= abort_wake;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_wake) begin
      staged_job <= abort_job;
    end
  end

  assign staged_dispatched = (hard_dispatch_valid && (hard_dispatch_job == staged_job)) ||
      (soft_dispatch_valid && (soft_dispatch_job == staged_job));
  assign staged_push = staged_wake && !staged_dispatched;

  kyl_fifo #(
      .T    (job_id_t),
      .DEPTH(NUM_JOBS)
  ) u_abort_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(staged_push),
      .push_ready(abort_push_ready),
      .push_data (staged_job),
      .pop_valid (abort_valid),
      .pop_ready (abort_ready),
      .pop_data  (abort_head),
      .level     (abort_level)
  );

  // jobs waiting to issue the read of their step, each at most once, with the retry lookup that
  // the read sends from stage 0
  logic        queue_valid;
  logic        queue_ready;
  read_entry_t queue_head;

  kyl_fifo #(
      .T    (read_entry_t),
      .DEPTH(NUM_JOBS)
  ) u_read_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (queue_entry),
      .pop_valid (queue_valid),
      .pop_ready (queue_ready),
      .pop_data  (queue_head),
      .level     (queue_level)
  );

  assign queue_lookup = queue_head.lookup;

  // Input registers of the unit events. Each takes its pins straight into flops and drives its
  // ready from a flop, so the event stage sees the event a cycle after its handshake.
  logic                            held_read_done_valid;
  logic                            held_read_done_ready;
  kyl_read_done_t                  held_read_done;
  logic                            held_out_done_valid;
  logic                            held_out_done_ready;
  kyl_out_done_t                   held_out_done;
  logic                            held_llr_return_valid;
  logic                            held_llr_return_ready;
  kyl_soft_return_t                held_llr_return;
  logic             [NUM_SOFT-1:0] held_soft_result_valid;
  logic             [NUM_SOFT-1:0] held_soft_result_ready;
  kyl_dec_result_t  [NUM_SOFT-1:0] held_soft_result;
  logic             [NUM_SOFT-1:0] held_soft_return_valid;
  logic             [NUM_SOFT-1:0] held_soft_return_ready;
  kyl_soft_return_t [NUM_SOFT-1:0] held_soft_return;
  logic             [NUM_HARD-1:0] held_hard_result_valid;
  logic             [NUM_HARD-1:0] held_hard_result_ready;
  kyl_dec_result_t  [NUM_HARD-1:0] held_hard_result;

  kyl_rx_slice #(
      .T    (kyl_read_done_t),
      .DEPTH(SLICE_DEPTH)
  ) u_read_done_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_done_valid),
      .in_ready (read_done_ready),
      .in_data  (read_done),
      .out_valid(held_read_done_valid),
      .out_ready(held_read_done_ready),
      .out_data (held_read_done)
  );

  kyl_rx_slice #(
      .T    (kyl_out_done_t),
      .DEPTH(SLICE_DEPTH)
  ) u_out_done_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_done_valid),
      .in_ready (out_done_ready),
      .in_data  (out_done),
      .out_valid(held_out_done_valid),
      .out_ready(held_out_done_ready),
      .out_data (held_out_done)
  );

  kyl_rx_slice #(
      .T    (kyl_soft_return_t),
      .DEPTH(SLICE_DEPTH)
  ) u_llr_return_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (llr_return_valid),
      .in_ready (llr_return_ready),
      .in_data  (llr_return),
      .out_valid(held_llr_return_valid),
      .out_ready(held_llr_return_ready),
      .out_data (held_llr_return)
  );

  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_soft_slices
    kyl_rx_slice #(
        .T    (kyl_dec_result_t),
        .DEPTH(SLICE_DEPTH)
    ) u_result_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (soft_result_valid[core]),
        .in_ready (soft_result_ready[core]),
        .in_data  (soft_result[core]),
        .out_valid(held_soft_result_valid[core]),
        .out_ready(held_soft_result_ready[core]),
        .out_data (held_soft_result[core])
    );

    kyl_rx_slice #(
        .T    (kyl_soft_return_t),
        .DEPTH(SLICE_DEPTH)
    ) u_return_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (soft_return_valid[core]),
        .in_ready (soft_return_ready[core]),
        .in_data  (soft_return[core]),
        .out_valid(held_soft_return_valid[core]),
        .out_ready(held_soft_return_ready[core]),
        .out_data (held_soft_return[core])
    );
  end

  for (genvar core = 0; core < NUM_HARD; core++) begin : g_hard_slices
    kyl_rx_slice #(
        .T    (kyl_dec_result_t),
        .DEPTH(SLICE_DEPTH)
    ) u_result_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (hard_result_valid[core]),
        .in_ready (hard_result_ready[core]),
        .in_data  (hard_result[core]),
        .out_valid(held_hard_result_valid[core]),
        .out_ready(held_hard_result_ready[core]),
        .out_data (held_hard_result[core])
    );
  end

  // source heads
  logic    [NUM_SOURCES-1:0] source_valid;
  job_id_t [NUM_SOURCES-1:0] source_job;
  stamp_t  [NUM_SOURCES-1:0] source_suspended;
  logic    [NUM_SOURCES-1:0] source_room;

  always_comb begin
    source_valid = '0;
    source_job = '0;
    source_suspended = '0;
    source_room = '0;

    source_valid[SRC_DISPATCH] = dispatch_valid;
    source_job[SRC_DISPATCH] = dispatch_head.job;
    source_room[SRC_DISPATCH] = launch_room;

    source_valid[SRC_SOFT_DISPATCH] = soft_dispatch_pop_valid;
    source_job[SRC_SOFT_DISPATCH] = soft_dispatch_head.job;
    source_room[SRC_SOFT_DISPATCH] = soft_launch_room;

    source_valid[SRC_ABORT] = abort_valid;
    source_job[SRC_ABORT] = abort_head;
    source_room[SRC_ABORT] = cpl_room;

    source_valid[SRC_READ] = queue_valid;
    source_job[SRC_READ] = queue_head.job;
    source_room[SRC_READ] = cpl_room && read_room && release_room;

    source_valid[SRC_READ_DONE] = held_read_done_valid;
    source_job[SRC_READ_DONE] = held_read_done.job;
    source_room[SRC_READ_DONE] = cpl_room;

    source_valid[SRC_OUT_DONE] = held_out_done_valid;
    source_job[SRC_OUT_DONE] = held_out_done.job;
    source_suspended[SRC_OUT_DONE] = held_out_done.suspended;
    source_room[SRC_OUT_DONE] = cpl_room;

    source_valid[SRC_LLR_RETURN] = held_llr_return_valid;
    source_job[SRC_LLR_RETURN] = held_llr_return.job;
    source_suspended[SRC_LLR_RETURN] = held_llr_return.suspended;
    source_room[SRC_LLR_RETURN] = cpl_room;

    for (int core = 0; core < NUM_SOFT; core++) begin
      source_valid[SRC_SOFT_RESULT+core] = held_soft_result_valid[core];
      source_job[SRC_SOFT_RESULT+core] = held_soft_result[core].job;
      source_suspended[SRC_SOFT_RESULT+core] = held_soft_result[core].suspended;
      source_room[SRC_SOFT_RESULT+core] = cpl_room;
      source_valid[SRC_SOFT_RETURN+core] = held_soft_return_valid[core];
      source_job[SRC_SOFT_RETURN+core] = held_soft_return[core].job;
      source_suspended[SRC_SOFT_RETURN+core] = held_soft_return[core].suspended;
      source_room[SRC_SOFT_RETURN+core] = cpl_room;
    end

    for (int core = 0; core < NUM_HARD; core++) begin
      source_valid[SRC_RESULT+core] = held_hard_result_valid[core];
      source_job[SRC_RESULT+core] = held_hard_result[core].job;
      source_suspended[SRC_RESULT+core] = held_hard_result[core].suspended;
      source_room[SRC_RESULT+core] = cpl_room;
    end
  end

  // admissions take the stage outright, so they never wait, and duplicates take nothing
  logic [NUM_SOURCES-1:0] source_request;
  logic [NUM_SOURCES-1:0] elected;
  logic [NUM_SOURCES-1:0] grant;
  // the readies decode the one-hot grant, so the arbiter's index output goes unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   SOURCE_W-1:0] elected_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   elected_valid;

  assign source_request = source_valid & source_room;

  kyl_rr_arb #(
      .N(NUM_SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (issue),
      .grant      (elected),
      .grant_index(elected_index),
      .grant_valid(elected_valid)
  );

  // A submission withholds the grant after the election rather than masking the requests, and a
  // duplicate does so too, which keeps the duplicate check off the paths into the queues.
  assign grant = elected & {NUM_SOURCES{!submit_hold}};
  assign issue = elected_valid && rst_n && !submit_hold;

  assign dispatch_ready = issue && grant[SRC_DISPATCH];
  assign soft_dispatch_pop_ready = issue && grant[SRC_SOFT_DISPATCH];
  assign abort_ready = issue && grant[SRC_ABORT];
  assign queue_ready = issue && grant[SRC_READ];
  assign held_read_done_ready = issue && grant[SRC_READ_DONE];
  assign held_out_done_ready = issue && grant[SRC_OUT_DONE];
  assign held_llr_return_ready = issue && grant[SRC_LLR_RETURN];

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      held_soft_result_ready[core] = issue && grant[SRC_SOFT_RESULT+core];
      held_soft_return_ready[core] = issue && grant[SRC_SOFT_RETURN+core];
    end
    for (int core = 0; core < NUM_HARD; core++) begin
      held_hard_result_ready[core] = issue && grant[SRC_RESULT+core];
    end
  end

  // An event is timed from the cycle its input register took it, the cycle before the register
  // offers it here, so the cycles it waits for the event stage are not charged to the job's
  // execution.
  logic   [NUM_SOURCES-1:0] source_waiting;
  stamp_t [NUM_SOURCES-1:0] source_offered;
  stamp_t                   offered_at;
  stamp_t                   taken_at;

  always_ff @(posedge clk) begin
    taken_at <= now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_waiting <= '0;
    end else begin
      source_waiting <= source_valid & ~({NUM_SOURCES{issue}} & grant);
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (!source_waiting[source]) begin
        source_offered[source] <= taken_at;
      end
    end
  end

  always_comb begin
    offered_at = taken_at;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (grant[source] && source_waiting[source]) begin
        offered_at = source_offered[source];
      end
    end
  end

  // The abort time waits in the since field of an aborted job, which nothing else writes until the
  // job completes. It is looked up at the head of the abort queue, so stage 1 needs no lookup.
  stamp_t abort_since;

  assign abort_since = job_since[abort_head];

  // granted event
  always_comb begin
    event_data = '0;
    // a read counts as in from the end of its last packet, not from its turn here, and a dispatch
    // from its own cycle
    if (grant[SRC_READ_DONE]) begin
      event_data.taken = held_read_done.ready_at;
    end else if (grant[SRC_DISPATCH]) begin
      event_data.taken = dispatch_head.taken;
    end else if (grant[SRC_SOFT_DISPATCH]) begin
      event_data.taken = soft_dispatch_head.taken;
    end else if (grant[SRC_ABORT]) begin
      event_data.taken = abort_since;
    end else begin
      event_data.taken = offered_at;
    end
    event_data.read_done = held_read_done;
    event_data.out_done  = held_out_done;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (grant[source]) begin
        event_data.job       = source_job[source];
        event_data.suspended = source_suspended[source];
      end
    end
    event_data.core      = dispatch_head.core;
    event_data.soft_core = soft_dispatch_head.core;
    event_data.ctx       = soft_dispatch_head.ctx;
    event_data.result    = held_hard_result[0];
    event_data.kind      = EVENT_HARD_RESULT;

    if (grant[SRC_DISPATCH]) begin
      event_data.kind = EVENT_DISPATCH;
    end else if (grant[SRC_SOFT_DISPATCH]) begin
      event_data.kind = EVENT_SOFT_DISPATCH;
    end else if (grant[SRC_ABORT]) begin
      event_data.kind = EVENT_ABORT;
    end else if (grant[SRC_READ]) begin
      event_data.kind = EVENT_READ;
    end else if (grant[SRC_READ_DONE]) begin
      event_data.kind = EVENT_READ_DONE;
    end else if (grant[SRC_OUT_DONE]) begin
      event_data.kind = EVENT_OUT_DONE;
    end else if (grant[SRC_LLR_RETURN]) begin
      event_data.kind = EVENT_SOFT_RETURN;
    end else begin
      for (int core = 0; core < NUM_SOFT; core++) begin
        if (grant[SRC_SOFT_RESULT+core]) begin
          event_data.kind   = EVENT_SOFT_RESULT;
          event_data.result = held_soft_result[core];
        end
        if (grant[SRC_SOFT_RETURN+core]) begin
          event_data.kind = EVENT_SOFT_RETURN;
        end
      end
      for (int core = 0; core < NUM_HARD; core++) begin
        if (grant[SRC_RESULT+core]) begin
          event_data.result = held_hard_result[core];
          event_data.core   = hcore_id_t'(core);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // queues that are sized never to fill
  assert property (@(posedge clk) disable iff (!rst_n) hard_dispatch_valid |-> dispatch_push_ready)
  else $error("kyl_job_source: dispatch queue full");
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_dispatch_valid |-> soft_dispatch_push_ready)
  else $error("kyl_job_source: soft dispatch queue full");
  assert property (@(posedge clk) disable iff (!rst_n) staged_push |-> abort_push_ready)
  else $error("kyl_job_source: abort queue full");
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready)
  else $error("kyl_job_source: read queue full");

  // each live job waits in at most one internal queue
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(abort_level) + 32'(queue_level) + 32'(dispatch_level) + 32'(soft_dispatch_level) <=
    NUM_JOBS)
  else $error("kyl_job_source: internal queues hold more entries than jobs");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dispatch_level) <= NUM_HARD)
  else $error("kyl_job_source: more dispatches waiting than hard cores");
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(soft_dispatch_level) <= SOFT_DISPATCH_DEPTH)
  else $error("kyl_job_source: more soft dispatches waiting than soft contexts");

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> $onehot(grant & source_request))
  else $error("kyl_job_source: grant of a source that did not request");

  // inputs hold while waiting
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done_valid && !read_done_ready |=> read_done_valid && $stable(
      read_done
  ))
  else $error("kyl_job_source: read_done changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    out_done_valid && !out_done_ready |=> out_done_valid && $stable(
      out_done
  ))
  else $error("kyl_job_source: out_done changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_return_valid && !llr_return_ready |=> llr_return_valid && $stable(
      llr_return
  ))
  else $error("kyl_job_source: llr_return changed while waiting");
`endif

  for (genvar core = 0; core < NUM_HARD; core++) begin : g_hard_checks
`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n)
      hard_result_valid[core] && !hard_result_ready[core] |=>
      hard_result_valid[core] && $stable(
        hard_result[core]
    ))
    else $error("kyl_job_source: hard result of core %0d changed while waiting", core);
`endif
  end

  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_soft_checks
`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n)
      soft_result_valid[core] && !soft_result_ready[core] |=>
      soft_result_valid[core] && $stable(
        soft_result[core]
    ))
    else $error("kyl_job_source: soft result of core %0d changed while waiting", core);
    assert property (@(posedge clk) disable iff (!rst_n)
      soft_return_valid[core] && !soft_return_ready[core] |=>
      soft_return_valid[core] && $stable(
        soft_return[core]
    ))
    else $error("kyl_job_source: soft return of core %0d changed while waiting", core);
`endif
  end

endmodule
