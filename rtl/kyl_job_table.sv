module kyl_job_table
  import kyl_pkg::*;
  import kyl_job_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    // submission
    input  logic                                                sub_valid,
    output logic                                                sub_ready,
    input  kyl_sub_t                                            sub_data,
    // binding
    input  logic             [ NUM_PROFILES-1:0]                cur_profile_bank,
    input  gen_t             [ NUM_PROFILES-1:0]                cur_profile_gen,
    input  logic             [ NUM_PROFILES-1:0]                prof_valid,
    input  logic                                                cur_llr_bank,
    input  logic                                                cur_retry_bank,
    output logic                                                ref_inc_valid,
    output prof_idx_t                                           ref_inc_profile,
    output kyl_binding_t                                        ref_inc_binding,
    output logic                                                ref_dec_valid,
    output prof_idx_t                                           ref_dec_profile,
    output kyl_binding_t                                        ref_dec_binding,
    // retry lookup and profile headers
    output logic                                                retry_bank,
    output logic             [      RETRY_W-1:0]                retry_list,
    output logic             [RETRY_INDEX_W-1:0]                retry_index,
    input  logic             [     OFFSET_W-1:0]                retry_offset,
    input  logic             [  RETRY_LEN_W-1:0]                retry_length,
    input  kyl_prof_hdr_t    [ NUM_PROFILES-1:0][NUM_BANKS-1:0] prof_hdr,
    // elections
    output logic             [     NUM_JOBS-1:0]                hard_eligible,
    output job_class_e       [     NUM_JOBS-1:0]                job_class,
    output stamp_t           [     NUM_JOBS-1:0]                job_deadline,
    output stamp_t           [     NUM_JOBS-1:0]                job_since,
    output stamp_t                                              now,
    // dispatch, always taken
    input  logic                                                hard_dispatch_valid,
    input  job_id_t                                             hard_dispatch_job,
    input  hcore_id_t                                           hard_dispatch_core,
    // launch
    output logic                                                launch_valid,
    input  logic                                                launch_ready,
    output kyl_hard_launch_t                                    launch_data,
    // reads
    output logic                                                read_req_valid,
    input  logic                                                read_req_ready,
    output kyl_read_req_t                                       read_req,
    input  logic                                                read_done_valid,
    output logic                                                read_done_ready,
    input  kyl_read_done_t                                      read_done,
    output logic                                                slot_release_valid,
    output logic             [ SLOT_COUNT_W-1:0]                slot_release_count,
    output slot_t            [              2:0]                slot_release_slots,
    // results
    input  logic             [     NUM_HARD-1:0]                hard_result_valid,
    output logic             [     NUM_HARD-1:0]                hard_result_ready,
    input  kyl_dec_result_t  [     NUM_HARD-1:0]                hard_result,
    input  logic                                                out_done_valid,
    output logic                                                out_done_ready,
    input  kyl_out_done_t                                       out_done,
    // completion
    output logic                                                cpl_valid,
    input  logic                                                cpl_ready,
    output kyl_cpl_t                                            cpl_data,
    // control
    input  logic                                                abort_valid,
    input  job_id_t                                             abort_job,
    output logic                                                abort_ack,
    output logic                                                abort_refused,
    output logic                                                evt_dup,
    output job_id_t                                             dup_job,
    output logic                                                evt_rejected,
    output logic                                                evt_miscorrection,
    output logic                                                evt_uncorrectable,
    output logic             [     NUM_HARD-1:0]                evt_hard_decode,
    output logic             [     NUM_HARD-1:0]                evt_hard_fail,
    output logic                                                evt_completion
);

  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned READ_DEPTH = 4;
  localparam int unsigned LAUNCH_DEPTH = 8;
  localparam int unsigned DISPATCH_DEPTH = 8;
  localparam int unsigned CPL_LEVEL_W = $clog2(CPL_DEPTH + 1);
  localparam int unsigned READ_LEVEL_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned LAUNCH_LEVEL_W = $clog2(LAUNCH_DEPTH + 1);
  localparam int unsigned DISPATCH_LEVEL_W = $clog2(DISPATCH_DEPTH + 1);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(NUM_JOBS + 1);

  // event sources of the payload pipeline
  localparam int unsigned SRC_DISPATCH = 0;
  localparam int unsigned SRC_ABORT = 1;
  localparam int unsigned SRC_READ = 2;
  localparam int unsigned SRC_READ_DONE = 3;
  localparam int unsigned SRC_OUT_DONE = 4;
  localparam int unsigned SRC_RESULT = 5;
  localparam int unsigned NUM_SOURCES = SRC_RESULT + NUM_HARD;
  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);

  typedef struct packed {
    job_id_t   job;
    hcore_id_t core;
  } dispatch_t;

  // time base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // per-job state, the full state vector for the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  job_state_e   [NUM_JOBS-1:0] job_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [NUM_JOBS-1:0] job_live;
  logic         [NUM_JOBS-1:0] job_aborted;
  logic                        abort_live;
  logic                        abort_wake;
  logic                        submit_take;
  logic                        update_valid;
  job_state_e                  update_state;
  logic                        free_valid;
  logic                        s2_valid;
  job_id_t                     s2_job;
  job_outcome_t                s2_outcome;

  kyl_job_state u_state (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .submit_valid  (submit_take),
      .submit_job    (sub_data.job),
      .submit_class  (sub_data.job_class),
      .dispatch_valid(hard_dispatch_valid),
      .dispatch_job  (hard_dispatch_job),
      .abort_valid   (abort_ack),
      .abort_job     (abort_job),
      .abort_live    (abort_live),
      .abort_wake    (abort_wake),
      .update_valid  (update_valid),
      .update_job    (s2_job),
      .update_state  (update_state),
      .update_since  (s2_outcome.entry.stamp),
      .deadline_valid(s2_valid && s2_outcome.set_deadline),
      .deadline_job  (s2_job),
      .deadline      (s2_outcome.deadline),
      .free_valid    (free_valid),
      .free_job      (cpl_data.job),
      .job_state     (job_state),
      .job_live      (job_live),
      .job_aborted   (job_aborted),
      .hard_eligible (hard_eligible),
      .job_class     (job_class),
      .job_deadline  (job_deadline),
      .job_since     (job_since)
  );

  // submission and duplicate check
  logic submit_dup;

  assign sub_ready   = rst_n;
  assign submit_dup  = sub_valid && job_live[sub_data.job];
  assign submit_take = sub_valid && rst_n && !submit_dup;

  // abort, answered in the cycle it is presented
  logic abort_take;

  assign abort_ack     = abort_valid && rst_n;
  assign abort_refused = !abort_live;
  assign abort_take    = abort_ack && abort_live;

  // levels and push readies of queues sized never to fill feed only the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [DISPATCH_LEVEL_W-1:0] dispatch_level;
  logic      [   QUEUE_LEVEL_W-1:0] abort_level;
  logic      [   QUEUE_LEVEL_W-1:0] queue_level;
  logic                             dispatch_push_ready;
  logic                             abort_push_ready;
  logic                             queue_push_ready;
  logic                             cpl_push_ready;
  logic                             read_push_ready;
  logic                             launch_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // dispatch queue, at most one entry per pending hard core
  logic                             dispatch_pop_valid;
  logic                             dispatch_pop_ready;
  dispatch_t                        dispatch_head;

  kyl_fifo #(
      .T    (dispatch_t),
      .DEPTH(DISPATCH_DEPTH)
  ) u_dispatch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(hard_dispatch_valid),
      .push_ready(dispatch_push_ready),
      .push_data ('{job: hard_dispatch_job, core: hard_dispatch_core}),
      .pop_valid (dispatch_pop_valid),
      .pop_ready (dispatch_pop_ready),
      .pop_data  (dispatch_head),
      .level     (dispatch_level)
  );

  // aborted ready jobs, each at most once
  logic    abort_pop_valid;
  logic    abort_pop_ready;
  job_id_t abort_head;

  kyl_fifo #(
      .T    (job_id_t),
      .DEPTH(NUM_JOBS)
  ) u_abort_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(abort_wake),
      .push_ready(abort_push_ready),
      .push_data (abort_job),
      .pop_valid (abort_pop_valid),
      .pop_ready (abort_pop_ready),
      .pop_data  (abort_head),
      .level     (abort_level)
  );

  // jobs waiting to issue the read of their step, each at most once
  logic    queue_push;
  logic    queue_pop_valid;
  logic    queue_pop_ready;
  job_id_t queue_head;

  kyl_fifo #(
      .T    (job_id_t),
      .DEPTH(NUM_JOBS)
  ) u_read_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (s2_job),
      .pop_valid (queue_pop_valid),
      .pop_ready (queue_pop_ready),
      .pop_data  (queue_head),
      .level     (queue_level)
  );

  // output queues
  logic                                  cpl_push;
  job_cpl_entry_t                        cpl_push_data;
  job_cpl_entry_t                        cpl_head;
  logic             [   CPL_LEVEL_W-1:0] cpl_level;
  logic                                  read_push;
  kyl_read_req_t                         read_push_data;
  logic             [  READ_LEVEL_W-1:0] read_level;
  logic                                  launch_push;
  kyl_hard_launch_t                      launch_push_data;
  logic             [LAUNCH_LEVEL_W-1:0] launch_level;

  kyl_fifo #(
      .T    (job_cpl_entry_t),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cpl_push),
      .push_ready(cpl_push_ready),
      .push_data (cpl_push_data),
      .pop_valid (cpl_valid),
      .pop_ready (cpl_ready),
      .pop_data  (cpl_head),
      .level     (cpl_level)
  );

  kyl_fifo #(
      .T    (kyl_read_req_t),
      .DEPTH(READ_DEPTH)
  ) u_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_push),
      .push_ready(read_push_ready),
      .push_data (read_push_data),
      .pop_valid (read_req_valid),
      .pop_ready (read_req_ready),
      .pop_data  (read_req),
      .level     (read_level)
  );

  kyl_fifo #(
      .T    (kyl_hard_launch_t),
      .DEPTH(LAUNCH_DEPTH)
  ) u_launch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(launch_push),
      .push_ready(launch_push_ready),
      .push_data (launch_push_data),
      .pop_valid (launch_valid),
      .pop_ready (launch_ready),
      .pop_data  (launch_data),
      .level     (launch_level)
  );

  // pipeline occupancy, for output room
  logic       s1_valid;
  job_event_t s1_event;
  logic       s1_may_cpl;
  logic       s1_may_read;
  logic       s1_may_launch;
  logic       s2_may_cpl;
  logic       s2_may_read;
  logic       s2_may_launch;
  logic       cpl_room;
  logic       read_room;
  logic       launch_room;

  assign s1_may_cpl = s1_valid && (s1_event.kind != EVENT_SUBMIT) &&
      (s1_event.kind != EVENT_DISPATCH);
  assign s1_may_read = s1_valid && (s1_event.kind == EVENT_READ);
  assign s1_may_launch = s1_valid && (s1_event.kind == EVENT_DISPATCH);
  assign s2_may_cpl = s2_valid && (s2_outcome.complete || s2_outcome.abortable);
  assign s2_may_read = s2_valid && s2_outcome.read;
  assign s2_may_launch = s2_valid && s2_outcome.launch;

  // an event issues only if every queue it may fill has room behind the two stages ahead
  assign cpl_room = ({1'b0, cpl_level} + (CPL_LEVEL_W + 1)'(s1_may_cpl) +
      (CPL_LEVEL_W + 1)'(s2_may_cpl)) < (CPL_LEVEL_W + 1)'(CPL_DEPTH);
  assign read_room = ({1'b0, read_level} + (READ_LEVEL_W + 1)'(s1_may_read) +
      (READ_LEVEL_W + 1)'(s2_may_read)) < (READ_LEVEL_W + 1)'(READ_DEPTH);
  assign launch_room = ({1'b0, launch_level} + (LAUNCH_LEVEL_W + 1)'(s1_may_launch) +
      (LAUNCH_LEVEL_W + 1)'(s2_may_launch)) < (LAUNCH_LEVEL_W + 1)'(LAUNCH_DEPTH);

  // source heads
  logic    [NUM_SOURCES-1:0] source_valid;
  job_id_t [NUM_SOURCES-1:0] source_job;
  logic    [NUM_SOURCES-1:0] source_room;
  logic    [NUM_SOURCES-1:0] source_request;

  always_comb begin
    source_valid[SRC_DISPATCH]  = dispatch_pop_valid;
    source_job[SRC_DISPATCH]    = dispatch_head.job;
    source_room[SRC_DISPATCH]   = launch_room;
    source_valid[SRC_ABORT]     = abort_pop_valid;
    source_job[SRC_ABORT]       = abort_head;
    source_room[SRC_ABORT]      = cpl_room;
    source_valid[SRC_READ]      = queue_pop_valid;
    source_job[SRC_READ]        = queue_head;
    source_room[SRC_READ]       = cpl_room && read_room;
    source_valid[SRC_READ_DONE] = read_done_valid;
    source_job[SRC_READ_DONE]   = read_done.job;
    source_room[SRC_READ_DONE]  = cpl_room;
    source_valid[SRC_OUT_DONE]  = out_done_valid;
    source_job[SRC_OUT_DONE]    = out_done.job;
    source_room[SRC_OUT_DONE]   = cpl_room;
    for (int core = 0; core < NUM_HARD; core++) begin
      source_valid[SRC_RESULT+core] = hard_result_valid[core];
      source_job[SRC_RESULT+core]   = hard_result[core].job;
      source_room[SRC_RESULT+core]  = cpl_room;
    end
  end

  // admissions take the stage outright, so they never wait, and duplicates take nothing
  assign source_request = source_valid & source_room & {NUM_SOURCES{!submit_take}};

  logic [NUM_SOURCES-1:0] grant;
  logic [   SOURCE_W-1:0] grant_index;
  logic                   grant_valid;
  logic                   issue;

  kyl_rr_arb #(
      .N(NUM_SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (issue),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign issue              = grant_valid && rst_n;

  // a result or output completion is timed from the cycle it was first offered, so the
  // cycles it waits for the event stage are not charged to the job's execution
  logic   [NUM_SOURCES-1:0] source_waiting;
  stamp_t [NUM_SOURCES-1:0] source_offered;
  stamp_t                   offered_at;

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
        source_offered[source] <= now;
      end
    end
  end

  always_comb begin
    offered_at = now;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (grant[source] && source_waiting[source]) begin
        offered_at = source_offered[source];
      end
    end
  end
  assign dispatch_pop_ready = issue && grant[SRC_DISPATCH];
  assign abort_pop_ready    = issue && grant[SRC_ABORT];
  assign queue_pop_ready    = issue && grant[SRC_READ];
  assign read_done_ready    = issue && grant[SRC_READ_DONE];
  assign out_done_ready     = issue && grant[SRC_OUT_DONE];

  always_comb begin
    for (int core = 0; core < NUM_HARD; core++) begin
      hard_result_ready[core] = issue && grant[SRC_RESULT+core];
    end
  end

  // stage 0: pick one event and read its entry
  job_event_t s0_event;

  always_comb begin
    s0_event = '0;
    // a read counts as in from the end of its last packet, not from its turn here
    s0_event.taken = grant[SRC_READ_DONE] ? read_done.ready_at : offered_at;
    s0_event.sub = sub_data;
    s0_event.read_done = read_done;
    s0_event.out_done = out_done;
    s0_event.binding = '{
        profile_bank: cur_profile_bank[sub_data.profile],
        profile_gen: cur_profile_gen[sub_data.profile],
        llr_bank: cur_llr_bank,
        retry_bank: cur_retry_bank
    };
    s0_event.prof_valid = prof_valid[sub_data.profile];
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (grant[source]) begin
        s0_event.job = source_job[source];
      end
    end
    s0_event.core   = dispatch_head.core;
    s0_event.result = hard_result[0];

    if (submit_take) begin
      s0_event.kind = EVENT_SUBMIT;
      s0_event.job  = sub_data.job;
    end else begin
      case (int'(grant_index))
        SRC_DISPATCH:  s0_event.kind = EVENT_DISPATCH;
        SRC_ABORT:     s0_event.kind = EVENT_ABORT;
        SRC_READ:      s0_event.kind = EVENT_READ;
        SRC_READ_DONE: s0_event.kind = EVENT_READ_DONE;
        SRC_OUT_DONE:  s0_event.kind = EVENT_OUT_DONE;
        default: begin
          s0_event.kind = EVENT_HARD_RESULT;
          for (int core = 0; core < NUM_HARD; core++) begin
            if (int'(grant_index) == SRC_RESULT + core) begin
              s0_event.result = hard_result[core];
              s0_event.core   = hcore_id_t'(core);
            end
          end
        end
      endcase
    end
  end

  job_entry_t stored;
  job_entry_t write_entry;

  kyl_prof_hdr0_t [NUM_PROFILES-1:0][NUM_BANKS-1:0] prof_hdr0;

  always_comb begin
    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        prof_hdr0[profile][bank] = prof_hdr[profile][bank].hdr0;
      end
    end
  end

  kyl_ram_2p #(
      .WIDTH($bits(job_entry_t)),
      .DEPTH(NUM_JOBS)
  ) u_payload (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (s2_valid && s2_outcome.write),
      .write_address(s2_job),
      .write_data   (write_entry),
      .read_enable  (issue && !submit_take),
      .read_address (s0_event.job),
      .read_data    (stored)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= submit_take || issue;
    end
  end

  always_ff @(posedge clk) begin
    if (submit_take || issue) begin
      s1_event <= s0_event;
    end
  end

  // stage 1: decide the outcome
  job_outcome_t s1_outcome;

  kyl_job_step u_step (
      .event_data  (s1_event),
      .stored      (stored),
      .since       (job_since[s1_event.job]),
      .prof_hdr0   (prof_hdr0),
      .retry_bank  (retry_bank),
      .retry_list  (retry_list),
      .retry_index (retry_index),
      .retry_offset(retry_offset),
      .retry_length(retry_length),
      .outcome     (s1_outcome)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_job     <= s1_event.job;
      s2_outcome <= s1_outcome;
    end
  end

  // stage 2: time totals, write-back and outputs
  logic                  aborted;
  logic                  complete;
  logic       [TIME_W:0] wait_sum;
  logic       [TIME_W:0] exec_sum;
  stamp_t                wait_total;
  stamp_t                exec_total;
  job_entry_t            entry;

  // an abort taken in this very cycle still lands on the step boundary being written
  assign aborted = s2_valid && s2_outcome.abortable &&
      (job_aborted[s2_job] || (abort_take && (abort_job == s2_job)));
  assign complete = s2_valid && (s2_outcome.complete || aborted);
  assign entry = s2_outcome.entry;

  assign wait_sum = {1'b0, entry.wait_cycles} +
      {1'b0, (s2_outcome.add_wait ? s2_outcome.elapsed : stamp_t'(0))};
  assign exec_sum = {1'b0, entry.exec_cycles} +
      {1'b0, (s2_outcome.add_exec ? s2_outcome.elapsed : stamp_t'(0))};
  assign wait_total = wait_sum[TIME_W] ? '1 : wait_sum[TIME_W-1:0];
  assign exec_total = exec_sum[TIME_W] ? '1 : exec_sum[TIME_W-1:0];

  always_comb begin
    write_entry = entry;
    write_entry.wait_cycles = wait_total;
    write_entry.exec_cycles = exec_total;
    if (s2_outcome.advance && !aborted) begin
      write_entry.step = entry.step + 1'b1;
    end
  end

  // job state
  assign update_valid = s2_valid && s2_outcome.set_state;
  assign update_state = aborted ? JOB_DONE : s2_outcome.next_state;

  // completion record
  assign cpl_push = complete;

  always_comb begin
    cpl_push_data = '0;
    cpl_push_data.record = '{
        job: s2_job,
        tag: entry.tag,
        status: (aborted ? STATUS_ABORTED : s2_outcome.status),
        job_class: entry.job_class,
        decoder: entry.decoder,
        final_step: entry.step,
        iterations: entry.iterations,
        syndrome_weight: entry.syndrome_weight,
        corr_0to1: entry.corr_0to1,
        corr_1to0: entry.corr_1to0,
        miscorrections: entry.miscorrections,
        wait_cycles: wait_total,
        exec_cycles: exec_total
    };
    cpl_push_data.counted = !entry.rejected;
    cpl_push_data.profile = entry.profile;
    cpl_push_data.binding = entry.binding;
    cpl_push_data.slot_count = entry.slot_count;
    cpl_push_data.slots = entry.slots;
  end

  // read of the step
  assign read_push = s2_valid && s2_outcome.read && !aborted;

  assign read_push_data = '{
          job: s2_job,
          job_class: entry.job_class,
          die: entry.die,
          page: entry.page,
          offset_idx: s2_outcome.offset_idx,
          transfer_only: (entry.step == STEP_FIRST),
          three_sense: 1'b0,
          holds_slot: (entry.slot_count != '0),
          slot: entry.slots[0],
          beats: s2_outcome.beats
      };

  // launch to the hard loader
  assign launch_push = s2_valid && s2_outcome.launch;

  assign launch_push_data = '{
          job: s2_job,
          core: s2_outcome.core,
          slot: entry.slots[0],
          profile: entry.profile,
          bank: entry.binding.profile_bank,
          gen: entry.binding.profile_gen,
          step: entry.step,
          buf_addr: {entry.buf_line, LINE_SHIFT'(0)}
      };

  assign queue_push = s2_valid && s2_outcome.enqueue && !aborted;

  // release as the record enters the completion queue
  assign free_valid = cpl_valid && cpl_ready;
  assign cpl_data = cpl_head.record;
  assign ref_dec_valid = free_valid && cpl_head.counted;
  assign ref_dec_profile = cpl_head.profile;
  assign ref_dec_binding = cpl_head.binding;
  assign slot_release_valid = free_valid && (cpl_head.slot_count != '0);
  assign slot_release_count = cpl_head.slot_count;
  assign slot_release_slots = cpl_head.slots;

  // references of an admitted job, raised in the cycle after the banks were sampled
  logic s1_submit;

  assign s1_submit       = s1_valid && (s1_event.kind == EVENT_SUBMIT);
  assign ref_inc_valid   = s1_submit && !s1_outcome.entry.rejected;
  assign ref_inc_profile = s1_event.sub.profile;
  assign ref_inc_binding = s1_event.binding;
  assign evt_rejected    = s1_submit && s1_outcome.entry.rejected;

  // counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_dup           <= 1'b0;
      dup_job           <= '0;
      evt_miscorrection <= 1'b0;
      evt_uncorrectable <= 1'b0;
      evt_hard_decode   <= '0;
      evt_hard_fail     <= '0;
      evt_completion    <= 1'b0;
    end else begin
      evt_dup           <= submit_dup && rst_n;
      evt_miscorrection <= s2_valid && s2_outcome.miscorrection;
      evt_uncorrectable <= free_valid && (cpl_data.status == STATUS_UNCORRECTABLE);
      evt_completion    <= free_valid;
      for (int core = 0; core < NUM_HARD; core++) begin
        evt_hard_decode[core] <= hard_dispatch_valid && (hard_dispatch_core == hcore_id_t'(core));
        evt_hard_fail[core]   <= s2_valid && s2_outcome.hard_fail &&
            (s2_outcome.core == hcore_id_t'(core));
      end
      if (submit_dup) begin
        dup_job <= sub_data.job;
      end
    end
  end

`ifndef SYNTHESIS
  // queues that are sized never to fill
  assert property (@(posedge clk) disable iff (!rst_n) hard_dispatch_valid |-> dispatch_push_ready)
  else $error("kyl_job_table: dispatch queue full");
  assert property (@(posedge clk) disable iff (!rst_n) abort_wake |-> abort_push_ready)
  else $error("kyl_job_table: abort queue full");
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready)
  else $error("kyl_job_table: read queue full");
  assert property (@(posedge clk) disable iff (!rst_n) cpl_push |-> cpl_push_ready)
  else $error("kyl_job_table: completion queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> read_push_ready)
  else $error("kyl_job_table: read request queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) launch_push |-> launch_push_ready)
  else $error("kyl_job_table: launch queue overrun");

  // inputs hold while waiting
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done_valid && !read_done_ready |=> read_done_valid && $stable(
      read_done
  ))
  else $error("kyl_job_table: read_done changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    out_done_valid && !out_done_ready |=> out_done_valid && $stable(
      out_done
  ))
  else $error("kyl_job_table: out_done changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_valid && !abort_ack |=> abort_valid && $stable(
      abort_job
  ))
  else $error("kyl_job_table: abort request changed while waiting");

  // events only arrive for a job in the matching state
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done_valid && read_done_ready |-> job_state[read_done.job] == JOB_READING)
  else $error("kyl_job_table: read_done for job %0d that has no read out", read_done.job);
  assert property (@(posedge clk) disable iff (!rst_n)
    out_done_valid && out_done_ready |-> job_state[out_done.job] == JOB_CORE)
  else $error("kyl_job_table: out_done for job %0d that no core holds", out_done.job);

  // one payload event per cycle, never two of one job in flight
  assert property (@(posedge clk) disable iff (!rst_n) !(submit_take && issue))
  else $error("kyl_job_table: submission and event issued together");
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && s2_valid |-> s1_event.job != s2_job)
  else $error("kyl_job_table: two events of job %0d in the pipeline", s2_job);
  assert property (@(posedge clk) disable iff (!rst_n)
    issue |-> !(s1_valid && (s1_event.job == s0_event.job)) &&
    !(s2_valid && (s2_job == s0_event.job)))
  else
    $error(
        "kyl_job_table: event of job %0d issued before its last write-back is readable",
        s0_event.job
    );

  // every completion names a job that is done, and a done job has its record queued
  assert property (@(posedge clk) disable iff (!rst_n)
    complete |-> job_state[s2_job] != JOB_FREE && job_state[s2_job] != JOB_READY)
  else $error("kyl_job_table: completion of job %0d in state %s", s2_job, job_state[s2_job].name());
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> job_state[cpl_data.job] == JOB_DONE)
  else $error("kyl_job_table: queued record of job %0d that is not done", cpl_data.job);

  // each live job waits in at most one internal queue
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(abort_level) + 32'(queue_level) + 32'(dispatch_level) <= NUM_JOBS)
  else $error("kyl_job_table: internal queues hold more entries than jobs");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dispatch_level) <= NUM_HARD)
  else $error("kyl_job_table: more dispatches waiting than hard cores");

  // submissions are taken in every cycle out of reset
  assert property (@(posedge clk) disable iff (!rst_n) sub_valid |-> sub_ready)
  else $error("kyl_job_table: submission refused out of reset");
`endif

  for (genvar core = 0; core < NUM_HARD; core++) begin : g_result_checks
`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n)
      hard_result_valid[core] && !hard_result_ready[core] |=>
      hard_result_valid[core] && $stable(
        hard_result[core]
    ))
    else $error("kyl_job_table: hard result of core %0d changed while waiting", core);
    assert property (@(posedge clk) disable iff (!rst_n)
      hard_result_valid[core] && hard_result_ready[core] |->
      !hard_result[core].success && job_state[hard_result[core].job] == JOB_CORE)
    else
      $error(
          "kyl_job_table: hard result of core %0d for job %0d is not a failed decode",
          core,
          hard_result[core].job
      );
`endif
  end

endmodule
