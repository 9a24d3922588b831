module kyl_recovery
  import kyl_pkg::*;
#(
    parameter kyl_cfg_t CFG = KYL_CFG_DEFAULT,
    parameter type sreq_t = kyl_sense_req_t,
    localparam int unsigned COUNT_W = $clog2(NUM_SLOTS + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          read_req_valid,
    output logic                          read_req_ready,
    input  kyl_read_req_t                 read_req,
    output logic                          read_done_valid,
    input  logic                          read_done_ready,
    output kyl_read_done_t                read_done,
    input  logic                          slot_release_valid,
    input  logic           [         1:0] slot_release_count,
    input  slot_t          [         2:0] slot_release_slots,
    input  logic           [NUM_JOBS-1:0] abort_mark,
    output logic                          arm_valid,
    output kyl_slot_arm_t                 arm,
    input  logic                          slot_done_valid,
    input  kyl_slot_done_t                slot_done,
    output logic                          sreq_valid,
    input  logic                          sreq_ready,
    output sreq_t                         sreq_data,
    input  logic           [ EPOCH_W-1:0] epoch,
    input  stamp_t                        now,
    input  logic           [ COUNT_W-1:0] slot_quota,
    output logic           [ COUNT_W-1:0] free_count,
    output logic           [ COUNT_W-1:0] background_count,
    output logic                          evt_sense_req
);

  localparam int unsigned SREQ_DEPTH = int'(CFG.sense_req_fifo_depth);
  localparam int unsigned SREQ_COUNT_W = $clog2(SREQ_DEPTH + 1);

  typedef struct packed {
    logic [DIE_W-1:0]    die;
    logic [PAGE_W-1:0]   page;
    logic [OFFSET_W-1:0] offset_idx;
    level_t              level_shift;
    logic                transfer_only;
    logic [BEAT_IDX_W:0] beats;
  } read_payload_t;

  // intake
  logic          intake;
  logic          intake_ready;
  read_payload_t intake_payload;

  assign read_req_ready = intake_ready;
  assign intake = read_req_valid && read_req_ready;

  assign intake_payload = '{
          die: read_req.die,
          page: read_req.page,
          offset_idx: read_req.offset_idx,
          level_shift: read_req.level_shift,
          transfer_only: read_req.transfer_only,
          beats: read_req.beats
      };

  // slot allocation
  logic                issue_room;
  logic                issue_valid;
  job_id_t             issue_job;
  slot_t               issue_slot;
  logic    [SEQ_W-1:0] issue_seq;
  logic    [      1:0] issue_sense_idx;
  job_id_t             end_job;
  job_id_t [NUM_SLOTS-1:0] slot_job;
  logic                cancel_valid;
  job_id_t             cancel_job;
  logic    [      1:0] cancel_taken;
  logic    [      1:0] cancel_dropped;

  kyl_recovery_alloc u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .intake_valid     (read_req_valid),
      .intake_ready     (intake_ready),
      .intake_job       (read_req.job),
      .intake_background(read_req.job_class != CLASS_HOST),
      .intake_three     (read_req.three_sense),
      .intake_holds_slot(read_req.holds_slot),
      .intake_slot      (read_req.slot),
      .abort_mark       (abort_mark),
      .release_valid    (slot_release_valid),
      .release_count    (slot_release_count),
      .release_slots    (slot_release_slots),
      .end_valid        (slot_done_valid),
      .end_slot         (slot_done.slot),
      .end_error        (slot_done.read_error),
      .end_job          (end_job),
      .slot_job         (slot_job),
      .quota            (slot_quota),
      .issue_room       (issue_room),
      .issue_valid      (issue_valid),
      .issue_job        (issue_job),
      .issue_slot       (issue_slot),
      .issue_seq        (issue_seq),
      .issue_sense_idx  (issue_sense_idx),
      .cancel_valid     (cancel_valid),
      .cancel_job       (cancel_job),
      .cancel_taken     (cancel_taken),
      .cancel_dropped   (cancel_dropped),
      .free_count       (free_count),
      .background_count (background_count)
  );

  // request fields by job
  read_payload_t payload;

  kyl_ram_2p #(
      .WIDTH($bits(read_payload_t)),
      .DEPTH(NUM_JOBS)
  ) u_payload (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (intake),
      .write_address(read_req.job),
      .write_data   (intake_payload),
      .read_enable  (issue_valid),
      .read_address (issue_job),
      .read_data    (payload)
  );

  // issue stage, one cycle behind the grant for the payload read
  logic                stage_valid;
  job_id_t             stage_job;
  slot_t               stage_slot;
  logic    [SEQ_W-1:0] stage_seq;
  logic    [      1:0] stage_sense_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= 1'b0;
    else stage_valid <= issue_valid;
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      stage_job       <= issue_job;
      stage_slot      <= issue_slot;
      stage_seq       <= issue_seq;
      stage_sense_idx <= issue_sense_idx;
    end
  end

  assign arm_valid = stage_valid;
  assign arm = '{
          slot: stage_slot,
          seq: stage_seq,
          epoch: epoch,
          sense_idx: stage_sense_idx,
          beats: payload.beats
      };

  // sense requests
  sreq_t                    request;
  logic  [SREQ_COUNT_W-1:0] sreq_level;

  // push side readiness feeds only the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     sreq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    request               = '0;
    request.job           = stage_job;
    request.die           = payload.die;
    request.page          = payload.page;
    request.offset_idx    = payload.offset_idx;
    request.level_shift   = payload.level_shift;
    request.sense_idx     = stage_sense_idx;
    request.transfer_only = payload.transfer_only;
    request.beats         = payload.beats;
    request.slot          = stage_slot;
    request.seq           = stage_seq;
    request.epoch         = epoch;
  end

  kyl_fifo #(
      .T    (sreq_t),
      .DEPTH(SREQ_DEPTH)
  ) u_sreq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage_valid),
      .push_ready(sreq_push_ready),
      .push_data (request),
      .pop_valid (sreq_valid),
      .pop_ready (sreq_ready),
      .pop_data  (sreq_data),
      .level     (sreq_level)
  );

  // a grant counts on the entry its stage will fill, so the stage never waits
  assign issue_room = ({1'b0, sreq_level} + (SREQ_COUNT_W + 1)'(stage_valid)) <
      (SREQ_COUNT_W + 1)'(SREQ_DEPTH);
  assign evt_sense_req = sreq_valid && sreq_ready;

  // read progress by job
  logic    [1:0] job_left        [NUM_JOBS];
  logic    [1:0] job_count       [NUM_JOBS];
  slot_t   [2:0] job_slots       [NUM_JOBS];
  logic          counted_end;
  logic          failed_end;
  logic          packet_read_end;
  logic          cancel_read_end;
  logic          read_end;
  job_id_t       read_end_job;

  // A read ends at its first failed packet. Its other packets stay outstanding and their slots
  // stay owned until they end, so a slot notes whether its packet still counts for its job's read,
  // and the end of a packet that no longer counts touches no read.
  logic [NUM_SLOTS-1:0] slot_counted;

  assign counted_end = slot_done_valid && slot_counted[slot_done.slot];
  assign failed_end  = counted_end && slot_done.read_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_counted <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (issue_valid && issue_slot == slot_t'(s)) slot_counted[s] <= 1'b1;
        else if (slot_done_valid && slot_done.slot == slot_t'(s)) slot_counted[s] <= 1'b0;
        else if (failed_end && end_job == slot_job[s]) slot_counted[s] <= 1'b0;
      end
    end
  end

  // Every slot keeps a copy of its job's read count left, updated by the same events as
  // job_left, so that a packet end finds its read's last packet from flops by its slot alone.
  // A slot armed in a cycle that also updates its new job takes the updated count.
  logic [          1:0] slot_left      [NUM_SLOTS];
  logic [          1:0] issue_left;
  logic [NUM_SLOTS-1:0] slot_read_last;

  always_comb begin
    issue_left = job_left[issue_job];
    if (intake && read_req.job == issue_job) issue_left = read_req.three_sense ? 2'd3 : 2'd1;
    else if (failed_end && end_job == issue_job) issue_left = '0;
    else if (counted_end && end_job == issue_job) issue_left = issue_left - 1'b1;
    else if (cancel_valid && cancel_job == issue_job) issue_left = issue_left - cancel_dropped;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) slot_left[s] <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (issue_valid && issue_slot == slot_t'(s)) slot_left[s] <= issue_left;
        else if (intake && read_req.job == slot_job[s])
          slot_left[s] <= read_req.three_sense ? 2'd3 : 2'd1;
        else if (failed_end && end_job == slot_job[s]) slot_left[s] <= '0;
        else if (counted_end && end_job == slot_job[s]) slot_left[s] <= slot_left[s] - 1'b1;
        else if (cancel_valid && cancel_job == slot_job[s])
          slot_left[s] <= slot_left[s] - cancel_dropped;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_read_last[s] = (slot_left[s] == 2'd1);
    end
  end

  assign packet_read_end = counted_end && (slot_read_last[slot_done.slot] || slot_done.read_error);
  assign cancel_read_end = cancel_valid && (job_left[cancel_job] == cancel_dropped);
  assign read_end = packet_read_end || cancel_read_end;
  assign read_end_job = slot_done_valid ? end_job : cancel_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        job_left[j]  <= '0;
        job_count[j] <= '0;
        job_slots[j] <= '0;
      end
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (intake && read_req.job == job_id_t'(j)) begin
          job_left[j] <= read_req.three_sense ? 2'd3 : 2'd1;
          job_count[j] <= read_req.three_sense ? 2'd3 : 2'd1;
          job_slots[j] <= {
            slot_t'(0), slot_t'(0), read_req.holds_slot ? read_req.slot : slot_t'(0)
          };
        end else begin
          if (failed_end && end_job == job_id_t'(j)) job_left[j] <= '0;
          else if (counted_end && end_job == job_id_t'(j)) job_left[j] <= job_left[j] - 1'b1;
          else if (cancel_valid && cancel_job == job_id_t'(j))
            job_left[j] <= job_left[j] - cancel_dropped;
          if (cancel_valid && cancel_job == job_id_t'(j)) job_count[j] <= cancel_taken;
          if (issue_valid && issue_job == job_id_t'(j)) job_slots[j][issue_sense_idx] <= issue_slot;
        end
      end
    end
  end

  // finished reads, stamped when they end
  typedef struct packed {
    job_id_t job;
    logic    read_error;
    stamp_t  ready_at;
  } done_entry_t;

  logic                                     done_pending;
  logic                                     done_take;
  done_entry_t                              done_entry;
  job_id_t                                  done_job;
  kyl_read_done_t                           done_record;

  // the pending done fifo reports its state only to the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     done_push_ready;
  logic           [ $clog2(NUM_JOBS+1)-1:0] done_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // a job has one read at a time, and reads cancelled before any slot hold none
  kyl_fifo #(
      .T    (done_entry_t),
      .DEPTH(NUM_JOBS)
  ) u_done_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_end),
      .push_ready(done_push_ready),
      .push_data ('{job: read_end_job, read_error: failed_end, ready_at: now}),
      .pop_valid (done_pending),
      .pop_ready (done_take),
      .pop_data  (done_entry),
      .level     (done_level)
  );

  assign done_job = done_entry.job;
  assign done_record = '{
          job: done_job,
          read_error: done_entry.read_error,
          slots: job_slots[done_job],
          slot_count: job_count[done_job],
          ready_at: done_entry.ready_at
      };

  kyl_skid #(
      .T(kyl_read_done_t)
  ) u_done_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_pending),
      .in_ready (done_take),
      .in_data  (done_record),
      .out_valid(read_done_valid),
      .out_ready(read_done_ready),
      .out_data (read_done)
  );

`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes and invariants
  a_read_req_held :
  assert property (read_req_valid && !read_req_ready |=> read_req_valid && $stable(read_req));

  a_read_done_held :
  assert property (read_done_valid && !read_done_ready |=> read_done_valid && $stable(read_done));

  a_sreq_held :
  assert property (sreq_valid && !sreq_ready |=> sreq_valid && $stable(sreq_data));

  a_one_read_per_job :
  assert property (intake |-> job_left[read_req.job] == '0);

  a_reread_single :
  assert property (intake |-> !(read_req.holds_slot && read_req.three_sense));

  a_read_length :
  assert property (intake |-> read_req.beats != '0 &&
                   read_req.beats <= (BEAT_IDX_W + 1)'(SLOT_BEATS));

  a_end_expected :
  assert property (counted_end |-> job_left[end_job] != '0);

  a_sreq_fifo_room :
  assert property (stage_valid |-> sreq_push_ready);

  a_done_fifo_room :
  assert property (read_end |-> done_push_ready);

  a_done_level :
  assert property (done_pending == (done_level != '0));

  a_cancel_outstanding :
  assert property (cancel_valid |-> job_left[cancel_job] >= cancel_dropped &&
                   job_count[cancel_job] >= cancel_taken);

  a_cancel_beside_own_end :
  assert property (cancel_valid && slot_done_valid |-> failed_end && cancel_job == end_job);

  a_slot_read_last :
  assert property (counted_end |->
    slot_read_last[slot_done.slot] == (job_left[end_job] == 2'd1));

  a_no_issue_after_failure :
  assert property (failed_end |-> !(issue_valid && issue_job == end_job));

  // every slot's copy, owned or not
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_left
    a_slot_left :
    assert property (slot_left[s] == job_left[slot_job[s]]);
  end

  a_one_read_end :
  assert property (!(packet_read_end && cancel_read_end));

  a_done_slots :
  assert property (read_done_valid |-> read_done.slot_count == 2'd1 ||
                   read_done.slot_count == 2'd3 || abort_mark[read_done.job] ||
                   read_done.read_error);

  // every sense request carries the level shift of its job's read
  level_t [NUM_JOBS-1:0] job_shift;

  always_ff @(posedge clk) begin
    if (intake) job_shift[read_req.job] <= read_req.level_shift;
  end

  a_sreq_level_shift :
  assert property (stage_valid |-> request.level_shift == job_shift[stage_job]);

  a_quota_range :
  assert property (slot_quota >= COUNT_W'(3) && slot_quota <= COUNT_W'(NUM_SLOTS));
`endif

endmodule
