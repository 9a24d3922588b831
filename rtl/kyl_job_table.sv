module kyl_job_table
  import kyl_pkg::*;
  import kyl_job_pkg::*;
#(
    parameter type sub_t = kyl_sub_t,
    parameter type cpl_t = kyl_cpl_t
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // submission
    input  logic                                                 sub_valid,
    output logic                                                 sub_ready,
    input  sub_t                                                 sub_data,
    // binding
    input  logic              [ NUM_PROFILES-1:0]                cur_profile_bank,
    input  gen_t              [ NUM_PROFILES-1:0]                cur_profile_gen,
    input  logic              [ NUM_PROFILES-1:0]                prof_valid,
    input  logic                                                 cur_llr_bank,
    input  logic                                                 cur_retry_bank,
    output logic                                                 ref_inc_valid,
    output prof_idx_t                                            ref_inc_profile,
    output kyl_binding_t                                         ref_inc_binding,
    output logic                                                 ref_dec_valid,
    output prof_idx_t                                            ref_dec_profile,
    output kyl_binding_t                                         ref_dec_binding,
    // retry lookup, list lengths and profile headers
    output logic                                                 retry_bank,
    output logic              [      RETRY_W-1:0]                retry_list,
    output logic              [RETRY_INDEX_W-1:0]                retry_index,
    input  logic              [     OFFSET_W-1:0]                retry_offset,
    input  retry_len_t        [    NUM_BANKS-1:0][NUM_RETRY-1:0] retry_lengths,
    input  kyl_prof_hdr_t     [ NUM_PROFILES-1:0][NUM_BANKS-1:0] prof_hdr,
    // elections
    output logic              [     NUM_JOBS-1:0]                hard_eligible,
    output logic              [     NUM_JOBS-1:0]                soft_eligible,
    output logic              [     NUM_JOBS-1:0]                job_abort_mark,
    output job_class_e        [     NUM_JOBS-1:0]                job_class,
    output stamp_t            [     NUM_JOBS-1:0]                job_deadline,
    output stamp_t            [     NUM_JOBS-1:0]                job_since,
    output stamp_t                                               now,
    // dispatch, always taken
    input  logic                                                 hard_dispatch_valid,
    input  job_id_t                                              hard_dispatch_job,
    input  hcore_id_t                                            hard_dispatch_core,
    input  logic                                                 soft_dispatch_valid,
    input  job_id_t                                              soft_dispatch_job,
    input  soft_idx_t                                            soft_dispatch_core,
    input  ctx_idx_t                                             soft_dispatch_ctx,
    // launches
    output logic                                                 launch_valid,
    input  logic                                                 launch_ready,
    output kyl_hard_launch_t                                     launch_data,
    output logic                                                 soft_launch_valid,
    input  logic                                                 soft_launch_ready,
    output kyl_soft_launch_t                                     soft_launch,
    // reads
    output logic                                                 read_req_valid,
    input  logic                                                 read_req_ready,
    output kyl_read_req_t                                        read_req,
    input  logic                                                 read_done_valid,
    output logic                                                 read_done_ready,
    input  kyl_read_done_t                                       read_done,
    output logic                                                 slot_release_valid,
    output logic              [ SLOT_COUNT_W-1:0]                slot_release_count,
    output slot_t             [              2:0]                slot_release_slots,
    // results and returns
    input  logic              [     NUM_HARD-1:0]                hard_result_valid,
    output logic              [     NUM_HARD-1:0]                hard_result_ready,
    input  kyl_dec_result_t   [     NUM_HARD-1:0]                hard_result,
    input  logic              [     NUM_SOFT-1:0]                soft_result_valid,
    output logic              [     NUM_SOFT-1:0]                soft_result_ready,
    input  kyl_dec_result_t   [     NUM_SOFT-1:0]                soft_result,
    input  logic              [     NUM_SOFT-1:0]                soft_return_valid,
    output logic              [     NUM_SOFT-1:0]                soft_return_ready,
    input  kyl_soft_return_t  [     NUM_SOFT-1:0]                soft_return,
    input  logic                                                 llr_return_valid,
    output logic                                                 llr_return_ready,
    input  kyl_soft_return_t                                     llr_return,
    input  logic                                                 out_done_valid,
    output logic                                                 out_done_ready,
    input  kyl_out_done_t                                        out_done,
    // completion
    output logic                                                 cpl_valid,
    input  logic                                                 cpl_ready,
    output cpl_t                                                 cpl_data,
    // read-level tracking
    input  level_t            [   NUM_GROUPS-1:0]                group_shift,
    output logic                                                 sample_valid,
    output kyl_track_sample_t                                    sample,
    // control
    input  logic                                                 abort_valid,
    input  job_id_t                                              abort_job,
    output logic                                                 abort_ack,
    output logic                                                 abort_refused,
    output logic                                                 evt_dup,
    output job_id_t                                              dup_job,
    output logic                                                 evt_rejected,
    output logic                                                 evt_miscorrection,
    output logic                                                 evt_uncorrectable,
    output logic              [     NUM_HARD-1:0]                evt_hard_decode,
    output logic              [     NUM_HARD-1:0]                evt_hard_fail,
    output logic                                                 evt_completion
);

  // completion queue entry with what is released as it leaves
  typedef struct packed {
    cpl_t                    record;
    group_t                  track_group;
    logic                    track_en;
    level_t                  read_shift;
    logic                    counted;
    prof_idx_t               profile;
    kyl_binding_t            binding;
    logic [SLOT_COUNT_W-1:0] slot_count;
    slot_t [2:0]             slots;
  } cpl_entry_t;

  // time base
  // The port takes a copy of the count that drives nothing else, so the path out of the unit
  // starts at flops beside the port and not at the ones that every stamp of the table loads.
  stamp_t count;
  (* dont_touch = "true" *)
  stamp_t count_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count      <= '0;
      count_port <= '0;
    end else begin
      count      <= count + 1'b1;
      count_port <= count_port + 1'b1;
    end
  end

  assign now = count_port;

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
  // the slots of the head are released by the output queues
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_entry_t                  cpl_head;
  /* verilator lint_on UNUSEDSIGNAL */

  kyl_job_state u_state (
      .clk                (clk),
      .rst_n              (rst_n),
      .now                (count),
      .submit_valid       (submit_take),
      .submit_job         (sub_data.job),
      .submit_class       (sub_data.job_class),
      .dispatch_valid     (hard_dispatch_valid),
      .dispatch_job       (hard_dispatch_job),
      .soft_dispatch_valid(soft_dispatch_valid),
      .soft_dispatch_job  (soft_dispatch_job),
      .abort_valid        (abort_ack),
      .abort_job          (abort_job),
      .abort_live         (abort_live),
      .abort_wake         (abort_wake),
      .update_valid       (update_valid),
      .update_job         (s2_job),
      .update_state       (update_state),
      .update_since       (s2_outcome.entry.stamp),
      .deadline_valid     (s2_valid && s2_outcome.set_deadline),
      .deadline_job       (s2_job),
      .deadline           (s2_outcome.deadline),
      .free_valid         (free_valid),
      .free_job           (cpl_head.record.job),
      .job_state          (job_state),
      .job_live           (job_live),
      .job_aborted        (job_aborted),
      .hard_eligible      (hard_eligible),
      .soft_eligible      (soft_eligible),
      .job_class          (job_class),
      .job_deadline       (job_deadline),
      .job_since          (job_since)
  );

  assign job_abort_mark = job_aborted;

  // submission and duplicate check
  logic submit_dup;
  logic submit_hold;

  assign sub_ready   = rst_n;
  assign submit_hold = sub_valid && rst_n;
  assign submit_dup  = sub_valid && job_live[sub_data.job];
  assign submit_take = sub_valid && rst_n && !submit_dup;

  // abort, answered in the cycle it is presented
  logic abort_take;

  assign abort_ack     = abort_valid && rst_n;
  assign abort_refused = !abort_live;
  assign abort_take    = abort_ack && abort_live;

  // stage 0: one event a cycle, an admission first
  logic          queue_push;
  read_entry_t   queue_entry;
  retry_lookup_t queue_lookup;
  logic          issue;
  job_event_t    granted;
  job_event_t    s0_event;
  logic          s1_valid;
  job_event_t    s1_event;
  sub_t          s1_sub;
  logic          cpl_room;
  logic          read_room;
  logic          launch_room;
  logic          soft_launch_room;
  logic          release_room;

  kyl_job_source u_source (
      .clk                (clk),
      .rst_n              (rst_n),
      .now                (count),
      .submit_hold        (submit_hold),
      .cpl_room           (cpl_room),
      .read_room          (read_room),
      .launch_room        (launch_room),
      .soft_launch_room   (soft_launch_room),
      .release_room       (release_room),
      .hard_dispatch_valid(hard_dispatch_valid),
      .hard_dispatch_job  (hard_dispatch_job),
      .hard_dispatch_core (hard_dispatch_core),
      .soft_dispatch_valid(soft_dispatch_valid),
      .soft_dispatch_job  (soft_dispatch_job),
      .soft_dispatch_core (soft_dispatch_core),
      .soft_dispatch_ctx  (soft_dispatch_ctx),
      .abort_wake         (abort_wake),
      .abort_job          (abort_job),
      .job_since          (job_since),
      .queue_push         (queue_push),
      .queue_entry        (queue_entry),
      .queue_lookup       (queue_lookup),
      .read_done_valid    (read_done_valid),
      .read_done_ready    (read_done_ready),
      .read_done          (read_done),
      .out_done_valid     (out_done_valid),
      .out_done_ready     (out_done_ready),
      .out_done           (out_done),
      .llr_return_valid   (llr_return_valid),
      .llr_return_ready   (llr_return_ready),
      .llr_return         (llr_return),
      .soft_result_valid  (soft_result_valid),
      .soft_result_ready  (soft_result_ready),
      .soft_result        (soft_result),
      .soft_return_valid  (soft_return_valid),
      .soft_return_ready  (soft_return_ready),
      .soft_return        (soft_return),
      .hard_result_valid  (hard_result_valid),
      .hard_result_ready  (hard_result_ready),
      .hard_result        (hard_result),
      .issue              (issue),
      .event_data         (granted)
  );

  always_comb begin
    s0_event = granted;
    s0_event.binding = '{
        profile_bank: cur_profile_bank[sub_data.profile],
        profile_gen: cur_profile_gen[sub_data.profile],
        llr_bank: cur_llr_bank,
        retry_bank: cur_retry_bank
    };
    s0_event.prof_valid = prof_valid[sub_data.profile];
    if (submit_hold) begin
      s0_event.kind  = EVENT_SUBMIT;
      s0_event.job   = sub_data.job;
      s0_event.taken = count;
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
      .read_enable  (issue),
      .read_address (s0_event.job),
      .read_data    (stored)
  );

  // Totals are written a stage after the payload, from stage 3. An event that issues while its
  // job's previous event is in stage 3 skips the totals read, which would collide with the write,
  // and stage 1 takes the totals from the register of that write instead.
  logic        totals_write;
  job_id_t     totals_job;
  job_totals_t totals_written;
  job_totals_t totals_read;
  logic        totals_collide;
  logic        totals_forward;
  job_totals_t totals_last;
  job_totals_t stored_totals;

  assign totals_collide = totals_write && (totals_job == granted.job);

  kyl_ram_2p #(
      .WIDTH($bits(job_totals_t)),
      .DEPTH(NUM_JOBS)
  ) u_totals (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (totals_write),
      .write_address(totals_job),
      .write_data   (totals_written),
      .read_enable  (issue && !totals_collide),
      .read_address (s0_event.job),
      .read_data    (totals_read)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      totals_forward <= 1'b0;
    end else begin
      totals_forward <= issue && totals_collide;
    end
  end

  always_ff @(posedge clk) begin
    if (totals_write) begin
      totals_last <= totals_written;
    end
  end

  assign stored_totals = totals_forward ? totals_last : totals_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= submit_take || issue;
    end
  end

  // The offset lookup of a read leaves flops loaded with the head of the read queue in stage 0,
  // and the profile store's answer, registered there, reaches stage 2. A submission needs no
  // lookup, because stage 1 selects its list length from the length flops of both banks.
  retry_lookup_t lookup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup <= '0;
    end else begin
      lookup <= queue_lookup;
    end
  end

  assign retry_bank  = lookup.bank;
  assign retry_list  = lookup.list;
  assign retry_index = lookup.index;

  // a duplicate loads stage 1 too, with its valid bit low
  always_ff @(posedge clk) begin
    if (submit_hold || issue) begin
      s1_event <= s0_event;
    end
    if (submit_hold) begin
      s1_sub <= sub_data;
    end
  end

  // Level shift bound in the cycle of the submission, before a change at its end. It is taken
  // every cycle, so it leaves submit_take's fanout alone, and stage 1 reads it only for a
  // submission, which is always the one of the cycle before.
  level_t bound_shift;
  level_t s1_bound_shift;

  assign bound_shift = sub_data.track_en ? group_shift[sub_data.track_group] : '0;

  always_ff @(posedge clk) begin
    s1_bound_shift <= bound_shift;
  end

  // stage 1: decide the outcome
  job_outcome_t s1_outcome;

  kyl_job_step #(
      .sub_t(sub_t)
  ) u_step (
      .event_data   (s1_event),
      .sub          (s1_sub),
      .stored       (stored),
      .stored_totals(stored_totals),
      .level_shift  (s1_bound_shift),
      .prof_hdr0    (prof_hdr0),
      .retry_lengths(retry_lengths),
      .outcome      (s1_outcome)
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
  logic             aborted;
  logic             complete;
  step_t            read_step;
  cpl_t             record;
  cpl_entry_t       cpl_push_data;
  kyl_read_req_t    read_push_data;
  kyl_hard_launch_t launch_push_data;
  kyl_soft_launch_t soft_launch_push_data;

  // an abort taken in this very cycle still lands on the step boundary being written
  assign aborted = s2_valid && s2_outcome.abortable &&
      (job_aborted[s2_job] || (abort_take && (abort_job == s2_job)));
  assign complete = s2_valid && (s2_outcome.complete || aborted);

  job_sum_t wait_sum;
  job_sum_t exec_sum;

  kyl_job_commit #(
      .cpl_t(cpl_t)
  ) u_commit (
      .job             (s2_job),
      .outcome         (s2_outcome),
      .aborted         (aborted),
      .retry_offset    (retry_offset),
      .write_entry     (write_entry),
      .wait_sum        (wait_sum),
      .exec_sum        (exec_sum),
      .record          (record),
      .read_data       (read_push_data),
      .launch_data     (launch_push_data),
      .soft_launch_data(soft_launch_push_data)
  );

  assign update_valid = s2_valid && s2_outcome.set_state;
  assign update_state = aborted ? JOB_DONE : s2_outcome.next_state;
  assign queue_push = s2_valid && s2_outcome.enqueue && !aborted;

  // the read queue carries the lookup of the offset of the step the job reads next
  assign read_step = s2_outcome.advance ? s2_outcome.next_step : s2_outcome.entry.step;
  assign queue_entry = '{
          job: s2_job,
          lookup: '{
              bank: s2_outcome.entry.binding.retry_bank,
              list: s2_outcome.entry.retry_list,
              index: RETRY_INDEX_W'(read_step - 1'b1)
          }
      };

  // stage 3: high halves of the totals, their write and the completion record
  logic       s3_write;
  logic       s3_cpl_valid;
  job_id_t    s3_job;
  job_sum_t   s3_wait_sum;
  job_sum_t   s3_exec_sum;
  cpl_entry_t s3_cpl_data;
  cpl_entry_t cpl_staged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_write     <= 1'b0;
      s3_cpl_valid <= 1'b0;
    end else begin
      s3_write     <= s2_valid && s2_outcome.write;
      s3_cpl_valid <= complete;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_job      <= s2_job;
      s3_wait_sum <= wait_sum;
      s3_exec_sum <= exec_sum;
      s3_cpl_data <= cpl_push_data;
    end
  end

  assign totals_write = s3_write;
  assign totals_job = s3_job;
  assign totals_written = '{
          wait_cycles: saturated_sum(s3_wait_sum),
          exec_cycles: saturated_sum(s3_exec_sum)
      };

  always_comb begin
    cpl_staged = s3_cpl_data;
    cpl_staged.record.wait_cycles = totals_written.wait_cycles;
    cpl_staged.record.exec_cycles = totals_written.exec_cycles;
  end

  always_comb begin
    cpl_push_data             = '0;
    cpl_push_data.record      = record;
    cpl_push_data.track_group = s2_outcome.entry.track_group;
    cpl_push_data.track_en    = s2_outcome.entry.track_en;
    cpl_push_data.read_shift  = s2_outcome.entry.read_shift;
    cpl_push_data.counted     = !s2_outcome.entry.rejected;
    cpl_push_data.profile     = s2_outcome.entry.profile;
    cpl_push_data.binding     = s2_outcome.entry.binding;
    cpl_push_data.slot_count  = s2_outcome.entry.slot_count;
    cpl_push_data.slots       = s2_outcome.entry.slots;
  end

  kyl_job_outq #(
      .entry_t(cpl_entry_t)
  ) u_outq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s1_valid             (s1_valid),
      .s1_kind              (s1_event.kind),
      .s2_valid             (s2_valid),
      .s2_outcome           (s2_outcome),
      .cpl_room             (cpl_room),
      .read_room            (read_room),
      .launch_room          (launch_room),
      .soft_launch_room     (soft_launch_room),
      .release_room         (release_room),
      .cpl_push             (s3_cpl_valid),
      .cpl_push_data        (cpl_staged),
      .read_push            (s2_valid && s2_outcome.read && !aborted),
      .read_push_data       (read_push_data),
      .launch_push          (s2_valid && s2_outcome.launch),
      .launch_push_data     (launch_push_data),
      .soft_launch_push     (s2_valid && s2_outcome.soft_launch),
      .soft_launch_push_data(soft_launch_push_data),
      .release_push         (s2_valid && s2_outcome.release_slot && !aborted),
      .release_push_slot    (s2_outcome.entry.slots[0]),
      .cpl_valid            (cpl_valid),
      .cpl_ready            (cpl_ready),
      .cpl_head             (cpl_head),
      .read_req_valid       (read_req_valid),
      .read_req_ready       (read_req_ready),
      .read_req             (read_req),
      .launch_valid         (launch_valid),
      .launch_ready         (launch_ready),
      .launch_data          (launch_data),
      .soft_launch_valid    (soft_launch_valid),
      .soft_launch_ready    (soft_launch_ready),
      .soft_launch          (soft_launch),
      .slot_release_valid   (slot_release_valid),
      .slot_release_count   (slot_release_count),
      .slot_release_slots   (slot_release_slots)
  );

  // ids and references are freed as the record leaves the completion queue
  assign free_valid = cpl_valid && cpl_ready;
  assign cpl_data = cpl_head.record;
  assign ref_dec_valid = free_valid && cpl_head.counted;
  assign ref_dec_profile = cpl_head.profile;
  assign ref_dec_binding = cpl_head.binding;

  // tracking sample as the record enters the completion queue, registered by the engine
  assign sample_valid = free_valid && cpl_head.track_en && (cpl_data.status == STATUS_OK) &&
      (cpl_data.final_step == STEP_FIRST);
  assign sample = '{
          group: cpl_head.track_group,
          read_shift: cpl_head.read_shift,
          corr_0to1: cpl_data.corr_0to1,
          corr_1to0: cpl_data.corr_1to0
      };

  // references of an admitted job, raised in the cycle after the banks were sampled
  logic s1_submit;

  assign s1_submit       = s1_valid && (s1_event.kind == EVENT_SUBMIT);
  assign ref_inc_valid   = s1_submit && !s1_outcome.entry.rejected;
  assign ref_inc_profile = s1_sub.profile;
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
  // the two counts agree
  assert property (@(posedge clk) disable iff (!rst_n) now == count)
  else $error("kyl_job_table: the port's time base differs from the table's");

  // an abort request holds while waiting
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
    out_done_valid && out_done_ready && out_done.decoder == DECODER_SOFT |->
    job_state[out_done.job] == JOB_SOFT)
  else $error("kyl_job_table: soft out_done for job %0d that no soft core holds", out_done.job);
  assert property (@(posedge clk) disable iff (!rst_n)
    out_done_valid && out_done_ready && out_done.decoder != DECODER_SOFT |->
    job_state[out_done.job] == JOB_CORE)
  else $error("kyl_job_table: hard out_done for job %0d that no hard core holds", out_done.job);
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_return_valid && llr_return_ready |-> job_state[llr_return.job] == JOB_SOFT)
  else $error("kyl_job_table: llr_return of job %0d that is not in the soft pool", llr_return.job);

  // dispatch and abort events carry the cycle of their dispatch or abort
  stamp_t [NUM_JOBS-1:0] dispatch_cycle;

  always_ff @(posedge clk) begin
    if (hard_dispatch_valid) dispatch_cycle[hard_dispatch_job] <= now;
    if (soft_dispatch_valid) dispatch_cycle[soft_dispatch_job] <= now;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && (s1_event.kind == EVENT_DISPATCH || s1_event.kind == EVENT_SOFT_DISPATCH) |->
    s1_event.taken == dispatch_cycle[s1_event.job])
  else $error("kyl_job_table: dispatch of job %0d timed from another cycle", s1_event.job);
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && s1_event.kind == EVENT_ABORT |-> s1_event.taken == job_since[s1_event.job])
  else $error("kyl_job_table: abort of job %0d timed from another cycle", s1_event.job);

  // the retry lookup of stage 1 is the one of its read
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && (s1_event.kind == EVENT_READ) && (stored.step != STEP_FIRST) &&
    (stored.step != STEP_SOFT) |->
    (lookup.bank == stored.binding.retry_bank) && (lookup.list == stored.retry_list) &&
    (lookup.index == RETRY_INDEX_W'(stored.step - 1'b1)))
  else $error("kyl_job_table: read of job %0d looks up another offset", s1_event.job);

  // one payload event per cycle, never two of one job in flight
  assert property (@(posedge clk) disable iff (!rst_n) !(submit_hold && issue))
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
    complete |-> job_state[s2_job] != JOB_FREE && job_state[s2_job] != JOB_READY &&
    job_state[s2_job] != JOB_SOFT_READY)
  else $error("kyl_job_table: completion of job %0d in state %s", s2_job, job_state[s2_job].name());
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> job_state[cpl_data.job] == JOB_DONE)
  else $error("kyl_job_table: queued record of job %0d that is not done", cpl_data.job);

  // the soft attempt gives up exactly the one slot it holds before it gathers three
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid && s2_outcome.release_slot |-> s2_outcome.entry.slot_count == SLOT_COUNT_W'(1) &&
    s2_outcome.read && s2_outcome.three_sense)
  else $error("kyl_job_table: soft attempt of job %0d releases a slot it does not hold", s2_job);
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid && s2_outcome.read |-> s2_outcome.three_sense == (s2_outcome.entry.step == STEP_SOFT))
  else $error("kyl_job_table: read of job %0d has the wrong number of sensings", s2_job);

  // a read cut short by an abort or a failed packet never reaches a decode
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done_valid && read_done_ready && read_done.slot_count != SLOT_COUNT_W'(1) &&
    read_done.slot_count != SLOT_COUNT_W'(3) |-> job_aborted[read_done.job] || read_done.read_error)
  else
    $error("kyl_job_table: short read of job %0d that is neither aborted nor failed", read_done.job);
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid && s2_outcome.soft_launch && s2_outcome.entry.step == STEP_SOFT |->
    s2_outcome.entry.slot_count == SLOT_COUNT_W'(3))
  else $error("kyl_job_table: soft attempt of job %0d launched without three slots", s2_job);

  // submissions are taken in every cycle out of reset
  assert property (@(posedge clk) disable iff (!rst_n) sub_valid |-> sub_ready)
  else $error("kyl_job_table: submission refused out of reset");

  // a job holds at most one soft context, from its soft dispatch to the event that ends the
  // decode, and soft events come only from the context that holds the job
  // The input registers take events of several sources in one cycle, so every soft end of a cycle
  // is followed.
  logic      [NUM_JOBS-1:0] in_context;
  soft_idx_t [NUM_JOBS-1:0] context_core;
  logic      [NUM_JOBS-1:0] soft_ended;

  always_comb begin
    soft_ended = '0;
    if (out_done_valid && out_done_ready && (out_done.decoder == DECODER_SOFT)) begin
      soft_ended[out_done.job] = 1'b1;
    end
    if (llr_return_valid && llr_return_ready) begin
      soft_ended[llr_return.job] = 1'b1;
    end
    for (int core = 0; core < NUM_SOFT; core++) begin
      if (soft_result_valid[core] && soft_result_ready[core]) begin
        soft_ended[soft_result[core].job] = 1'b1;
      end
      if (soft_return_valid[core] && soft_return_ready[core]) begin
        soft_ended[soft_return[core].job] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_context   <= '0;
      context_core <= '0;
    end else begin
      in_context <= in_context & ~soft_ended;
      if (soft_dispatch_valid) begin
        in_context[soft_dispatch_job]   <= 1'b1;
        context_core[soft_dispatch_job] <= soft_dispatch_core;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    soft_dispatch_valid |-> !in_context[soft_dispatch_job])
  else $error("kyl_job_table: job %0d placed in a second soft context", soft_dispatch_job);
  assert property (@(posedge clk) disable iff (!rst_n) (soft_ended & ~in_context) == '0)
  else $error("kyl_job_table: soft event of a job that holds no soft context");
  assert property (@(posedge clk) disable iff (!rst_n) (soft_eligible & in_context) == '0)
  else $error("kyl_job_table: a soft-eligible job is held by a soft context");

  // one record per admission, releasing the references that its admission raised
  logic         [NUM_JOBS-1:0] record_owed;
  logic         [NUM_JOBS-1:0] record_queued;
  logic         [NUM_JOBS-1:0] refs_held;
  prof_idx_t    [NUM_JOBS-1:0] refs_profile;
  kyl_binding_t [NUM_JOBS-1:0] refs_binding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_owed   <= '0;
      record_queued <= '0;
      refs_held     <= '0;
    end else begin
      if (free_valid) begin
        record_owed[cpl_data.job]   <= 1'b0;
        record_queued[cpl_data.job] <= 1'b0;
        refs_held[cpl_data.job]     <= 1'b0;
      end
      if (submit_take) record_owed[sub_data.job] <= 1'b1;
      if (complete) record_queued[s2_job] <= 1'b1;
      if (ref_inc_valid) begin
        refs_held[s1_event.job]    <= 1'b1;
        refs_profile[s1_event.job] <= ref_inc_profile;
        refs_binding[s1_event.job] <= ref_inc_binding;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) submit_take |-> !record_owed[sub_data.job])
  else $error("kyl_job_table: job %0d admitted while its record is owed", sub_data.job);
  assert property (@(posedge clk) disable iff (!rst_n)
    complete |-> record_owed[s2_job] && !record_queued[s2_job])
  else $error("kyl_job_table: second record, or record of a job not admitted, for job %0d", s2_job);
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> record_queued[cpl_data.job])
  else $error("kyl_job_table: job %0d freed without its record", cpl_data.job);

  // no dispatch reaches a job whose record, of an abort or any other end, is already queued
  assert property (@(posedge clk) disable iff (!rst_n)
    hard_dispatch_valid |-> record_owed[hard_dispatch_job] && !record_queued[hard_dispatch_job])
  else $error("kyl_job_table: dispatch of job %0d after its completion", hard_dispatch_job);
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_dispatch_valid |-> record_owed[soft_dispatch_job] && !record_queued[soft_dispatch_job])
  else $error("kyl_job_table: soft dispatch of job %0d after its completion", soft_dispatch_job);
  assert property (@(posedge clk) disable iff (!rst_n) ref_inc_valid |-> !refs_held[s1_event.job])
  else $error("kyl_job_table: references of job %0d raised twice", s1_event.job);
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> (ref_dec_valid == refs_held[cpl_data.job]) &&
    (!ref_dec_valid || ((ref_dec_profile == refs_profile[cpl_data.job]) &&
                        (ref_dec_binding == refs_binding[cpl_data.job]))))
  else
    $error(
        "kyl_job_table: references released by job %0d differ from those it raised", cpl_data.job
    );


  // the totals of every event equal those of an accounting that takes one event at a time
  job_totals_t [NUM_JOBS-1:0] totals_model;
  logic                       s1_reference_base;
  stamp_t                     s1_reference_wait;
  stamp_t                     s1_reference_exec;
  stamp_t                     s1_elapsed;
  logic        [    TIME_W:0] s1_ran;
  logic                       s2_reference_valid;
  logic                       s2_reference_base;
  stamp_t                     s2_reference_wait;
  stamp_t                     s2_reference_exec;
  logic                       s3_reference_valid;
  logic                       s3_reference_base;
  stamp_t                     s3_reference_wait;
  stamp_t                     s3_reference_exec;

  function automatic stamp_t saturated_add(stamp_t total, stamp_t add);
    logic [TIME_W:0] sum;
    sum = {1'b0, total} + {1'b0, add};
    return sum[TIME_W] ? '1 : sum[TIME_W-1:0];
  endfunction

  assign s1_elapsed = s1_event.taken - stored.stamp;
  assign s1_ran = {1'b0, s1_elapsed} - {1'b0, s1_event.suspended};

  always_comb begin
    s1_reference_base = (s1_event.kind != EVENT_SUBMIT);
    s1_reference_wait = '0;
    s1_reference_exec = '0;
    case (s1_event.kind)
      EVENT_DISPATCH, EVENT_SOFT_DISPATCH, EVENT_ABORT: s1_reference_wait = s1_elapsed;
      EVENT_HARD_RESULT, EVENT_SOFT_RESULT, EVENT_SOFT_RETURN, EVENT_OUT_DONE: begin
        s1_reference_wait = s1_event.suspended;
        s1_reference_exec = s1_ran[TIME_W] ? '0 : s1_ran[TIME_W-1:0];
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_reference_valid <= 1'b0;
      s3_reference_valid <= 1'b0;
    end else begin
      s2_reference_valid <= s1_valid;
      s3_reference_valid <= s2_reference_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_reference_base <= s1_reference_base;
    s2_reference_wait <= s1_reference_wait;
    s2_reference_exec <= s1_reference_exec;
    s3_reference_base <= s2_reference_base;
    s3_reference_wait <= s2_reference_wait;
    s3_reference_exec <= s2_reference_exec;
    if (totals_write) totals_model[totals_job] <= totals_written;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && (s1_event.kind != EVENT_SUBMIT) |-> stored_totals == totals_model[s1_event.job])
  else
    $error(
        "kyl_job_table: stage 1 of job %0d reads totals other than its last written", s1_event.job
    );
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_reference_valid |-> totals_written.wait_cycles == saturated_add(
      s3_reference_base ? totals_model[totals_job].wait_cycles : '0, s3_reference_wait
  ) && totals_written.exec_cycles == saturated_add(
      s3_reference_base ? totals_model[totals_job].exec_cycles : '0, s3_reference_exec
  ))
  else $error("kyl_job_table: totals of job %0d differ from one event at a time", totals_job);

  // tracking fields of every job as submitted, and the shift bound then
  logic   [NUM_JOBS-1:0] track_en_model;
  group_t [NUM_JOBS-1:0] track_group_model;
  level_t [NUM_JOBS-1:0] read_shift_model;
  level_t [NUM_JOBS-1:0] bound_model;

  always_ff @(posedge clk) begin
    if (submit_take) begin
      track_en_model[sub_data.job] <= sub_data.track_en;
      track_group_model[sub_data.job] <= sub_data.track_group;
      read_shift_model[sub_data.job] <= sub_data.read_shift;
      bound_model[sub_data.job] <= group_shift[sub_data.track_group] & {LEVEL_W{sub_data.track_en}};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    read_req_valid |-> read_req.level_shift == bound_model[read_req.job])
  else
    $error(
        "kyl_job_table: read of job %0d carries shift %0d, bound %0d",
        read_req.job,
        read_req.level_shift,
        bound_model[read_req.job]
    );

  // a sample exactly for each ok record of a tracked job decoded from its first read
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_valid == (free_valid && track_en_model[cpl_data.job] &&
                     (cpl_data.status == STATUS_OK) && (cpl_data.final_step == STEP_FIRST)))
  else $error("kyl_job_table: tracking sample wrong for the record of job %0d", cpl_data.job);
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_valid |-> (sample.group == track_group_model[cpl_data.job]) &&
    (sample.read_shift == read_shift_model[cpl_data.job]) &&
    (sample.corr_0to1 == cpl_data.corr_0to1) && (sample.corr_1to0 == cpl_data.corr_1to0))
  else $error("kyl_job_table: tracking sample of job %0d differs from its job", cpl_data.job);

`endif

  for (genvar core = 0; core < NUM_HARD; core++) begin : g_result_checks
`ifndef SYNTHESIS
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

  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_soft_checks
`ifndef SYNTHESIS

    // a soft-ready job never has a soft event
    assert property (@(posedge clk) disable iff (!rst_n)
      soft_result_valid[core] && soft_result_ready[core] |->
      !soft_result[core].success && job_state[soft_result[core].job] == JOB_SOFT &&
      context_core[soft_result[core].job] == soft_idx_t'(core))
    else
      $error(
          "kyl_job_table: soft result of core %0d for job %0d is not a failed decode it holds",
          core,
          soft_result[core].job
      );
    assert property (@(posedge clk) disable iff (!rst_n)
      soft_return_valid[core] && soft_return_ready[core] |->
      job_state[soft_return[core].job] == JOB_SOFT &&
      context_core[soft_return[core].job] == soft_idx_t'(core))
    else
      $error(
          "kyl_job_table: soft return of core %0d for job %0d that it does not hold",
          core,
          soft_return[core].job
      );
`endif
  end

endmodule
