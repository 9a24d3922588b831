module kyl_job_step
  import kyl_pkg::*;
  import kyl_job_pkg::*;
#(
    parameter type sub_t = kyl_sub_t
) (
    // the job ids of the event are used by the table only
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_event_t                                       event_data,
    input  sub_t                                             sub,
    /* verilator lint_on UNUSEDSIGNAL */
    input  job_entry_t                                       stored,
    input  job_totals_t                                      stored_totals,
    input  level_t                                           level_shift,
    input  kyl_prof_hdr0_t [NUM_PROFILES-1:0][NUM_BANKS-1:0] prof_hdr0,
    input  retry_len_t     [   NUM_BANKS-1:0][NUM_RETRY-1:0] retry_lengths,
    output job_outcome_t                                     outcome
);

  job_entry_t                admitted;
  retry_len_t                list_length;
  logic                      budget_ok;
  logic                      start_ok;
  logic                      descriptor_ok;
  logic                      more_steps;
  logic                      soft_attempt;
  step_t                     failed_step;
  logic           [HALF_W:0] elapsed_low;
  logic           [HALF_W:0] run_low;
  job_time_t                 time_parts;
  kyl_prof_hdr0_t            header;

  // admission checks, the length in the bank bound in stage 0
  assign list_length = retry_lengths[event_data.binding.retry_bank][sub.retry_list];
  assign budget_ok = (sub.iter_budget != '0) && (sub.iter_budget <= ITER_W'(MAX_ITER));
  assign start_ok = (sub.start_step == STEP_SOFT) ||
      ({1'b0, sub.start_step} <= (STEP_W + 1)'(list_length));
  assign descriptor_ok = event_data.prof_valid && budget_ok && start_ok &&
      (sub.buf_addr[LINE_SHIFT-1:0] == '0);

  always_comb begin
    admitted = '0;
    admitted.tag = sub.tag;
    admitted.job_class = sub.job_class;
    admitted.profile = sub.profile;
    admitted.llr_map = sub.llr_map;
    admitted.retry_list = sub.retry_list;
    admitted.buf_line = sub.buf_addr[AXI_ADDR_W-1:LINE_SHIFT];
    admitted.die = sub.die;
    admitted.page = sub.page;
    admitted.track_group = sub.track_group;
    admitted.track_en = sub.track_en;
    admitted.read_shift = sub.read_shift;
    admitted.level_shift = level_shift;
    admitted.iter_budget = sub.iter_budget;
    admitted.binding = event_data.binding;
    admitted.rejected = !descriptor_ok;
    admitted.retry_length = list_length;
    admitted.step = sub.start_step;
    admitted.decoder = DECODER_NONE;
    admitted.stamp = event_data.taken;
  end

  // ladder position
  assign soft_attempt = (stored.step == STEP_SOFT);
  assign more_steps = ({1'b0, stored.step} < (STEP_W + 1)'(stored.retry_length));
  assign failed_step = more_steps ? stored.step + 1'b1 : STEP_SOFT;
  assign header = prof_hdr0[stored.profile][stored.binding.profile_bank];

  // Only the low halves of taken - stamp and of its difference with the suspended cycles are
  // formed here, each with its borrow. A 32-bit carry chain after the payload read does not fit
  // the cycle, so stage 2 forms the high halves.
  assign elapsed_low = {1'b0, event_data.taken[HALF_W-1:0]} - {1'b0, stored.stamp[HALF_W-1:0]};
  assign run_low = {1'b0, elapsed_low[HALF_W-1:0]} - {1'b0, event_data.suspended[HALF_W-1:0]};

  always_comb begin
    time_parts                = '0;
    time_parts.elapsed_low    = elapsed_low[HALF_W-1:0];
    time_parts.elapsed_borrow = elapsed_low[HALF_W];
    time_parts.run_low        = run_low[HALF_W-1:0];
    time_parts.run_borrow     = run_low[HALF_W];
    time_parts.taken_high     = event_data.taken[TIME_W-1:HALF_W];
    time_parts.stamp_high     = stored.stamp[TIME_W-1:HALF_W];
    time_parts.suspended      = event_data.suspended;
  end

  always_comb begin
    outcome = '0;
    outcome.entry = stored;
    outcome.totals = stored_totals;
    outcome.time_parts = time_parts;
    outcome.next_state = JOB_DONE;
    outcome.status = STATUS_OK;
    outcome.beats = beats_of(header);
    outcome.core = event_data.core;
    outcome.soft_core = event_data.soft_core;
    outcome.ctx = event_data.ctx;
    outcome.next_step = stored.step;

    case (event_data.kind)
      EVENT_SUBMIT: begin
        outcome.write = 1'b1;
        outcome.entry = admitted;
        outcome.totals = '0;
        outcome.enqueue = 1'b1;
        outcome.set_deadline = 1'b1;
        outcome.deadline = event_data.taken + sub.deadline;
      end

      EVENT_READ: begin
        outcome.set_state = 1'b1;
        if (stored.rejected) begin
          outcome.complete = 1'b1;
          outcome.status   = STATUS_REJECTED;
        end else begin
          // the soft attempt gives up the job's slot before it gathers three
          outcome.write        = soft_attempt;
          outcome.three_sense  = soft_attempt;
          outcome.release_slot = soft_attempt && (stored.slot_count != '0);
          outcome.read         = 1'b1;
          outcome.next_state   = JOB_READING;
          outcome.abortable    = 1'b1;
        end
      end

      EVENT_READ_DONE: begin
        outcome.write            = 1'b1;
        outcome.set_state        = 1'b1;
        outcome.entry.slot_count = event_data.read_done.slot_count;
        outcome.entry.slots      = event_data.read_done.slots;
        if (event_data.read_done.read_error) begin
          outcome.complete = 1'b1;
          outcome.status   = STATUS_READ_ERROR;
        end else begin
          outcome.next_state  = soft_attempt ? JOB_SOFT_READY : JOB_READY;
          outcome.entry.stamp = event_data.taken;
          outcome.abortable   = 1'b1;
        end
      end

      EVENT_DISPATCH: begin
        outcome.write                   = 1'b1;
        outcome.launch                  = 1'b1;
        outcome.time_parts.wait_elapsed = 1'b1;
        outcome.entry.stamp             = event_data.taken;
      end

      EVENT_SOFT_DISPATCH: begin
        outcome.write                   = 1'b1;
        outcome.soft_launch             = 1'b1;
        outcome.time_parts.wait_elapsed = 1'b1;
        outcome.entry.stamp             = event_data.taken;
      end

      EVENT_HARD_RESULT: begin
        // the same data goes on to a one-sense soft decode
        outcome.write                     = 1'b1;
        outcome.set_state                 = 1'b1;
        outcome.time_parts.exec_run       = 1'b1;
        outcome.time_parts.wait_suspended = 1'b1;
        outcome.hard_fail                 = 1'b1;
        outcome.entry.decoder             = DECODER_HARD;
        outcome.entry.iterations          = event_data.result.iterations;
        outcome.entry.syndrome_weight     = event_data.result.syndrome_weight;
        outcome.entry.corr_0to1           = '0;
        outcome.entry.corr_1to0           = '0;
        outcome.entry.stamp               = event_data.taken;
        outcome.next_state                = JOB_SOFT_READY;
        outcome.abortable                 = 1'b1;
      end

      EVENT_SOFT_RESULT: begin
        outcome.write                     = 1'b1;
        outcome.set_state                 = 1'b1;
        outcome.time_parts.exec_run       = 1'b1;
        outcome.time_parts.wait_suspended = 1'b1;
        outcome.entry.decoder             = DECODER_SOFT;
        outcome.entry.iterations          = event_data.result.iterations;
        outcome.entry.syndrome_weight     = event_data.result.syndrome_weight;
        outcome.entry.corr_0to1           = '0;
        outcome.entry.corr_1to0           = '0;
        if (soft_attempt) begin
          outcome.complete = 1'b1;
          outcome.status   = STATUS_UNCORRECTABLE;
        end else begin
          outcome.enqueue    = 1'b1;
          outcome.advance    = 1'b1;
          outcome.next_step  = failed_step;
          outcome.next_state = JOB_QUEUED;
          outcome.abortable  = 1'b1;
        end
      end

      EVENT_SOFT_RETURN: begin
        // handed back before its decode ended, so it restarts from its channel llrs
        outcome.write                     = 1'b1;
        outcome.set_state                 = 1'b1;
        outcome.time_parts.exec_run       = 1'b1;
        outcome.time_parts.wait_suspended = 1'b1;
        outcome.entry.stamp               = event_data.taken;
        outcome.next_state                = JOB_SOFT_READY;
        outcome.abortable                 = 1'b1;
      end

      EVENT_OUT_DONE: begin
        outcome.write                     = 1'b1;
        outcome.set_state                 = 1'b1;
        outcome.time_parts.exec_run       = 1'b1;
        outcome.time_parts.wait_suspended = 1'b1;
        outcome.entry.decoder             = event_data.out_done.decoder;
        outcome.entry.iterations          = event_data.out_done.iterations;
        outcome.entry.syndrome_weight     = '0;
        outcome.entry.corr_0to1           = event_data.out_done.corr_0to1;
        outcome.entry.corr_1to0           = event_data.out_done.corr_1to0;
        // every bad crc counts, also beside a failed write
        if (!event_data.out_done.crc_ok) begin
          outcome.miscorrection = 1'b1;
          if (stored.miscorrections != '1) begin
            outcome.entry.miscorrections = stored.miscorrections + 1'b1;
          end
        end

        if (event_data.out_done.dma_error) begin
          outcome.complete = 1'b1;
          outcome.status   = STATUS_DMA_ERROR;
        end else if (event_data.out_done.crc_ok) begin
          outcome.complete = 1'b1;
          outcome.status   = STATUS_OK;
        end else begin
          // a miscorrection fails the decode like a failed one of the same decoder
          if (event_data.out_done.decoder != DECODER_SOFT) begin
            outcome.entry.stamp = event_data.taken;
            outcome.next_state  = JOB_SOFT_READY;
            outcome.abortable   = 1'b1;
          end else if (soft_attempt) begin
            outcome.complete = 1'b1;
            outcome.status   = STATUS_UNCORRECTABLE;
          end else begin
            outcome.enqueue    = 1'b1;
            outcome.advance    = 1'b1;
            outcome.next_step  = failed_step;
            outcome.next_state = JOB_QUEUED;
            outcome.abortable  = 1'b1;
          end
        end
      end

      EVENT_ABORT: begin
        outcome.time_parts.wait_elapsed = 1'b1;
        outcome.set_state               = 1'b1;
        outcome.complete                = 1'b1;
        outcome.status                  = STATUS_ABORTED;
      end

      default: begin
      end
    endcase
  end

endmodule
