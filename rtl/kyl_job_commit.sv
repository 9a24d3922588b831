module kyl_job_commit
  import kyl_pkg::*;
  import kyl_job_pkg::*;
#(
    parameter type cpl_t = kyl_cpl_t
) (
    input  job_id_t                         job,
    // the flags of the outcome that drive the table itself are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_outcome_t                    outcome,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            aborted,
    // offset of the read's lookup, answered by the profile store a cycle after stage 1 sent it
    input  logic             [OFFSET_W-1:0] retry_offset,
    output job_entry_t                      write_entry,
    output job_sum_t                        wait_sum,
    output job_sum_t                        exec_sum,
    output cpl_t                            record,
    output kyl_read_req_t                   read_data,
    output kyl_hard_launch_t                launch_data,
    output kyl_soft_launch_t                soft_launch_data
);

  job_entry_t                   entry;
  job_totals_t                  totals;
  job_time_t                    parts;
  logic        [    HALF_W-1:0] elapsed_high;
  logic        [      HALF_W:0] run_high;
  logic        [    HALF_W-1:0] wait_add_low;
  logic        [    HALF_W-1:0] wait_add_high;
  logic        [      HALF_W:0] wait_low;
  logic        [      HALF_W:0] exec_low;
  logic                         exec_counted;
  logic        [AXI_ADDR_W-1:0] buf_addr;
  logic        [  OFFSET_W-1:0] read_offset;

  assign entry = outcome.entry;
  assign totals = outcome.totals;
  assign parts = outcome.time_parts;
  assign buf_addr = {entry.buf_line, LINE_SHIFT'(0)};

  // high halves of taken - stamp and of its difference with the suspended cycles
  assign elapsed_high = parts.taken_high - parts.stamp_high - HALF_W'(parts.elapsed_borrow);
  assign run_high = {1'b0, elapsed_high} - {1'b0, parts.suspended[TIME_W-1:HALF_W]} -
      (HALF_W + 1)'(parts.run_borrow);

  // the execution part counts as zero when the suspended cycles exceed it
  assign exec_counted = parts.exec_run && !run_high[HALF_W];

  always_comb begin
    wait_add_low  = '0;
    wait_add_high = '0;
    if (parts.wait_elapsed) begin
      wait_add_low  = parts.elapsed_low;
      wait_add_high = elapsed_high;
    end else if (parts.wait_suspended) begin
      wait_add_low  = parts.suspended[HALF_W-1:0];
      wait_add_high = parts.suspended[TIME_W-1:HALF_W];
    end
  end

  // low halves of the totals, the execution sum is formed before it is known to count
  assign wait_low = {1'b0, totals.wait_cycles[HALF_W-1:0]} + {1'b0, wait_add_low};
  assign exec_low = {1'b0, totals.exec_cycles[HALF_W-1:0]} + {1'b0, parts.run_low};

  always_comb begin
    wait_sum.high     = totals.wait_cycles[TIME_W-1:HALF_W];
    wait_sum.add_high = wait_add_high;
    wait_sum.carry    = wait_low[HALF_W];
    wait_sum.low      = wait_low[HALF_W-1:0];
    exec_sum.high     = totals.exec_cycles[TIME_W-1:HALF_W];
    exec_sum.add_high = exec_counted ? run_high[HALF_W-1:0] : '0;
    exec_sum.carry    = exec_counted && exec_low[HALF_W];
    exec_sum.low      = exec_counted ? exec_low[HALF_W-1:0] : totals.exec_cycles[HALF_W-1:0];
  end

  // write-back, an aborted job keeps its step and slots for the record
  always_comb begin
    write_entry = entry;
    if (outcome.advance && !aborted) begin
      write_entry.step = outcome.next_step;
    end
    if (outcome.release_slot && !aborted) begin
      write_entry.slot_count = '0;
    end
  end

  // completion record
  always_comb begin
    record                 = '0;
    record.job             = job;
    record.tag             = entry.tag;
    record.status          = aborted ? STATUS_ABORTED : outcome.status;
    record.job_class       = entry.job_class;
    record.decoder         = entry.decoder;
    record.final_step      = entry.step;
    record.iterations      = entry.iterations;
    record.syndrome_weight = entry.syndrome_weight;
    record.corr_0to1       = entry.corr_0to1;
    record.corr_1to0       = entry.corr_1to0;
    record.miscorrections  = entry.miscorrections;
  end

  // read of the step, offset zero for a first read and the soft attempt
  assign read_offset = ((entry.step == STEP_FIRST) || (entry.step == STEP_SOFT)) ? '0 :
      retry_offset;

  always_comb begin
    read_data               = '0;
    read_data.job           = job;
    read_data.job_class     = entry.job_class;
    read_data.die           = entry.die;
    read_data.page          = entry.page;
    read_data.offset_idx    = read_offset;
    read_data.level_shift   = entry.level_shift;
    read_data.transfer_only = (entry.step == STEP_FIRST);
    read_data.three_sense   = outcome.three_sense;
    read_data.holds_slot    = (entry.slot_count != '0) && !outcome.three_sense;
    read_data.slot          = entry.slots[0];
    read_data.beats         = outcome.beats;
  end

  // launch to the hard loader
  always_comb begin
    launch_data          = '0;
    launch_data.job      = job;
    launch_data.core     = outcome.core;
    launch_data.slot     = entry.slots[0];
    launch_data.profile  = entry.profile;
    launch_data.bank     = entry.binding.profile_bank;
    launch_data.gen      = entry.binding.profile_gen;
    launch_data.step     = entry.step;
    launch_data.buf_addr = buf_addr;
  end

  // launch to the llr generator, slots in sense order
  always_comb begin
    soft_launch_data             = '0;
    soft_launch_data.job         = job;
    soft_launch_data.core        = outcome.soft_core;
    soft_launch_data.ctx         = outcome.ctx;
    soft_launch_data.host        = (entry.job_class == CLASS_HOST);
    soft_launch_data.three_sense = (entry.step == STEP_SOFT);
    soft_launch_data.slots       = entry.slots;
    soft_launch_data.profile     = entry.profile;
    soft_launch_data.bank        = entry.binding.profile_bank;
    soft_launch_data.gen         = entry.binding.profile_gen;
    soft_launch_data.llr_bank    = entry.binding.llr_bank;
    soft_launch_data.llr_map     = entry.llr_map;
    soft_launch_data.step        = entry.step;
    soft_launch_data.iter_budget = entry.iter_budget;
    soft_launch_data.buf_addr    = buf_addr;
  end

endmodule
