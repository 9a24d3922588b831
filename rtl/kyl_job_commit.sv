module kyl_job_commit
  import kyl_pkg::*;
  import kyl_job_pkg::*;
#(
    parameter type cpl_t = kyl_cpl_t
) (
    input  job_id_t          job,
    // the flags of the outcome that drive the table itself are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_outcome_t     outcome,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             aborted,
    output job_entry_t       write_entry,
    output cpl_t             record,
    output kyl_read_req_t    read_data,
    output kyl_hard_launch_t launch_data,
    output kyl_soft_launch_t soft_launch_data
);

  job_entry_t                  entry;
  logic       [      TIME_W:0] wait_sum;
  logic       [      TIME_W:0] exec_sum;
  logic       [AXI_ADDR_W-1:0] buf_addr;

  assign entry    = outcome.entry;
  assign buf_addr = {entry.buf_line, LINE_SHIFT'(0)};

  // Totals are kept as a wrapping sum and a sticky flag of its carry, and read as 2^32 - 1 once the
  // flag is set. The table holds them in that form, so that the write-back follows the sum without
  // a 32-bit select, and the record is saturated a stage later.
  assign wait_sum = {1'b0, entry.wait_cycles} + {1'b0, outcome.wait_add};
  assign exec_sum = {1'b0, entry.exec_cycles} + {1'b0, outcome.exec_add};

  // write-back, an aborted job keeps its step and slots for the record
  always_comb begin
    write_entry = entry;
    write_entry.wait_cycles = wait_sum[TIME_W-1:0];
    write_entry.exec_cycles = exec_sum[TIME_W-1:0];
    write_entry.wait_over = entry.wait_over || wait_sum[TIME_W];
    write_entry.exec_over = entry.exec_over || exec_sum[TIME_W];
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
    record.wait_cycles     = wait_sum[TIME_W-1:0];
    record.exec_cycles     = exec_sum[TIME_W-1:0];
  end

  // read of the step
  always_comb begin
    read_data               = '0;
    read_data.job           = job;
    read_data.job_class     = entry.job_class;
    read_data.die           = entry.die;
    read_data.page          = entry.page;
    read_data.offset_idx    = outcome.offset_idx;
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
