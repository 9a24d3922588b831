module kyl_job_table_formal
  import kyl_pkg::*;
  import kyl_job_pkg::*;
(
    input logic                                                clk,
    input job_id_t                                             chosen,
    input logic                                                sub_valid,
    input kyl_sub_t                                            sub_data,
    input logic             [ NUM_PROFILES-1:0]                cur_profile_bank,
    input gen_t             [ NUM_PROFILES-1:0]                cur_profile_gen,
    input logic             [ NUM_PROFILES-1:0]                prof_valid,
    input logic                                                cur_llr_bank,
    input logic                                                cur_retry_bank,
    input logic             [              7:0]                retry_offset,
    input retry_len_t       [    NUM_BANKS-1:0][NUM_RETRY-1:0] retry_lengths,
    input kyl_prof_hdr_t    [ NUM_PROFILES-1:0][NUM_BANKS-1:0] prof_hdr,
    input level_t           [   NUM_GROUPS-1:0]                group_shift,
    input logic                                                hard_dispatch_valid,
    input job_id_t                                             hard_dispatch_job,
    input hcore_id_t                                           hard_dispatch_core,
    input logic                                                soft_dispatch_valid,
    input job_id_t                                             soft_dispatch_job,
    input soft_idx_t                                           soft_dispatch_core,
    input ctx_idx_t                                            soft_dispatch_ctx,
    input logic                                                launch_ready,
    input logic                                                soft_launch_ready,
    input logic                                                read_req_ready,
    input logic                                                read_done_valid,
    input kyl_read_done_t                                      read_done,
    input logic             [     NUM_HARD-1:0]                hard_result_valid,
    input kyl_dec_result_t  [     NUM_HARD-1:0]                hard_result,
    input logic             [     NUM_SOFT-1:0]                soft_result_valid,
    input kyl_dec_result_t  [     NUM_SOFT-1:0]                soft_result,
    input logic             [     NUM_SOFT-1:0]                soft_return_valid,
    input kyl_soft_return_t [     NUM_SOFT-1:0]                soft_return,
    input logic                                                llr_return_valid,
    input kyl_soft_return_t                                    llr_return,
    input logic                                                out_done_valid,
    input kyl_out_done_t                                       out_done,
    input logic                                                abort_valid,
    input job_id_t                                             abort_job,
    input logic                                                port_ready,
    input logic                                                ring_en,
    input logic             [             16:0]                ring_head,
    input logic                                                ring_wr_ready,
    input logic                                                ring_rsp_valid,
    input logic                                                ring_rsp_error
);

  localparam kyl_cfg_t CFG = '{
      num_hard_cores: 8'(NUM_HARD),
      num_soft_cores: 8'(NUM_SOFT),
      ingest_fifo_depth: 16'd4,
      cpl_fifo_depth: 16'd2,
      dma_outstanding: 16'd8,
      sense_req_fifo_depth: 16'd8,
      launch_fifo_depth: 16'd4
  };

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // job table
  logic             sub_ready;
  logic [NUM_JOBS-1:0] hard_eligible;
  logic [NUM_JOBS-1:0] soft_eligible;
  logic             launch_valid;
  kyl_hard_launch_t launch_data;
  logic             soft_launch_valid;
  kyl_soft_launch_t soft_launch;
  logic             read_req_valid;
  kyl_read_req_t    read_req;
  logic             read_done_ready;
  logic [NUM_HARD-1:0] hard_result_ready;
  logic [NUM_SOFT-1:0] soft_result_ready;
  logic [NUM_SOFT-1:0] soft_return_ready;
  logic             llr_return_ready;
  logic             out_done_ready;
  logic             record_valid;
  logic             record_ready;
  kyl_cpl_t         record;
  logic             evt_dup;
  job_id_t          dup_job;
  logic             abort_ack;
  logic             abort_refused;
  logic             ref_inc_valid;
  prof_idx_t        ref_inc_profile;
  kyl_binding_t     ref_inc_binding;
  logic             ref_dec_valid;
  prof_idx_t        ref_dec_profile;
  kyl_binding_t     ref_dec_binding;

  kyl_job_table u_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .sub_valid          (sub_valid),
      .sub_ready          (sub_ready),
      .sub_data           (sub_data),
      .cur_profile_bank   (cur_profile_bank),
      .cur_profile_gen    (cur_profile_gen),
      .prof_valid         (prof_valid),
      .cur_llr_bank       (cur_llr_bank),
      .cur_retry_bank     (cur_retry_bank),
      .ref_inc_valid      (ref_inc_valid),
      .ref_inc_profile    (ref_inc_profile),
      .ref_inc_binding    (ref_inc_binding),
      .ref_dec_valid      (ref_dec_valid),
      .ref_dec_profile    (ref_dec_profile),
      .ref_dec_binding    (ref_dec_binding),
      .retry_bank         (),
      .retry_list         (),
      .retry_index        (),
      .retry_offset       (retry_offset),
      .retry_lengths      (retry_lengths),
      .prof_hdr           (prof_hdr),
      .group_shift        (group_shift),
      .sample_valid       (),
      .sample             (),
      .hard_eligible      (hard_eligible),
      .soft_eligible      (soft_eligible),
      .job_abort_mark     (),
      .job_class          (),
      .job_deadline       (),
      .job_since          (),
      .now                (),
      .hard_dispatch_valid(hard_dispatch_valid),
      .hard_dispatch_job  (hard_dispatch_job),
      .hard_dispatch_core (hard_dispatch_core),
      .soft_dispatch_valid(soft_dispatch_valid),
      .soft_dispatch_job  (soft_dispatch_job),
      .soft_dispatch_core (soft_dispatch_core),
      .soft_dispatch_ctx  (soft_dispatch_ctx),
      .launch_valid       (launch_valid),
      .launch_ready       (launch_ready),
      .launch_data        (launch_data),
      .soft_launch_valid  (soft_launch_valid),
      .soft_launch_ready  (soft_launch_ready),
      .soft_launch        (soft_launch),
      .read_req_valid     (read_req_valid),
      .read_req_ready     (read_req_ready),
      .read_req           (read_req),
      .read_done_valid    (read_done_valid),
      .read_done_ready    (read_done_ready),
      .read_done          (read_done),
      .slot_release_valid (),
      .slot_release_count (),
      .slot_release_slots (),
      .hard_result_valid  (hard_result_valid),
      .hard_result_ready  (hard_result_ready),
      .hard_result        (hard_result),
      .soft_result_valid  (soft_result_valid),
      .soft_result_ready  (soft_result_ready),
      .soft_result        (soft_result),
      .soft_return_valid  (soft_return_valid),
      .soft_return_ready  (soft_return_ready),
      .soft_return        (soft_return),
      .llr_return_valid   (llr_return_valid),
      .llr_return_ready   (llr_return_ready),
      .llr_return         (llr_return),
      .out_done_valid     (out_done_valid),
      .out_done_ready     (out_done_ready),
      .out_done           (out_done),
      .cpl_valid          (record_valid),
      .cpl_ready          (record_ready),
      .cpl_data           (record),
      .abort_valid        (abort_valid),
      .abort_job          (abort_job),
      .abort_ack          (abort_ack),
      .abort_refused      (abort_refused),
      .evt_dup            (evt_dup),
      .dup_job            (dup_job),
      .evt_rejected       (),
      .evt_miscorrection  (),
      .evt_uncorrectable  (),
      .evt_hard_decode    (),
      .evt_hard_fail      (),
      .evt_completion     ()
  );

  kyl_job_env u_env (
      .clk                (clk),
      .rst_n              (rst_n),
      .hard_eligible      (hard_eligible),
      .soft_eligible      (soft_eligible),
      .read_req_valid     (read_req_valid),
      .read_req_ready     (read_req_ready),
      .read_req           (read_req),
      .launch_valid       (launch_valid),
      .launch_ready       (launch_ready),
      .launch_data        (launch_data),
      .soft_launch_valid  (soft_launch_valid),
      .soft_launch_ready  (soft_launch_ready),
      .soft_launch        (soft_launch),
      .hard_dispatch_valid(hard_dispatch_valid),
      .hard_dispatch_job  (hard_dispatch_job),
      .soft_dispatch_valid(soft_dispatch_valid),
      .soft_dispatch_job  (soft_dispatch_job),
      .read_done_valid    (read_done_valid),
      .read_done_ready    (read_done_ready),
      .read_done          (read_done),
      .hard_result_valid  (hard_result_valid),
      .hard_result_ready  (hard_result_ready),
      .hard_result        (hard_result),
      .soft_result_valid  (soft_result_valid),
      .soft_result_ready  (soft_result_ready),
      .soft_result        (soft_result),
      .soft_return_valid  (soft_return_valid),
      .soft_return_ready  (soft_return_ready),
      .soft_return        (soft_return),
      .llr_return_valid   (llr_return_valid),
      .llr_return_ready   (llr_return_ready),
      .llr_return         (llr_return),
      .out_done_valid     (out_done_valid),
      .out_done_ready     (out_done_ready),
      .out_done           (out_done)
  );

  // completion queue with a four-entry ring at address zero
  logic     port_valid;
  kyl_cpl_t port_data;
  logic     ring_wr_valid;

  kyl_cpl #(
      .CFG(CFG)
  ) u_cpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .entry_valid     (record_valid),
      .entry_ready     (record_ready),
      .entry_data      (record),
      .evt_completion  (),
      .cpl_valid       (port_valid),
      .cpl_ready       (port_ready),
      .cpl_data        (port_data),
      .ring_en         (ring_en),
      .ring_base       ('0),
      .ring_size       (17'd4),
      .ring_head       (ring_head),
      .ring_tail       (),
      .ring_stopped    (),
      .ring_error      (),
      .ring_error_entry(),
      .ring_wr_valid   (ring_wr_valid),
      .ring_wr_ready   (ring_wr_ready),
      .ring_wr_addr    (),
      .ring_wr_data    (),
      .ring_rsp_valid  (ring_rsp_valid),
      .ring_rsp_error  (ring_rsp_error)
  );

  // ring writes are answered once each, at most four in flight
  logic [2:0] ring_writes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_writes <= '0;
    end else begin
      ring_writes <= ring_writes + 3'(ring_wr_valid && ring_wr_ready) - 3'(ring_rsp_valid);
    end
  end

  // job ids in every queue and stage, read through the registers of each unit
  `define KYL_FIFO_JOBS(NAME, FIFO, SIZE, FIELD) \
    localparam int unsigned NAME``_RING = ((SIZE) > 1) ? (SIZE) - 1 : 1; \
    localparam int unsigned NAME``_PTR_W = (NAME``_RING > 1) ? $clog2(NAME``_RING) : 1; \
    job_id_t [2**NAME``_PTR_W-1:0] NAME``_ring; \
    logic [NUM_JOBS-1:0][3:0] NAME``_count; \
    for (genvar entry = 0; entry < 2 ** NAME``_PTR_W; entry++) begin : g_``NAME \
      assign NAME``_ring[entry] = FIFO.g_flops.g_ring.ring[entry]FIELD; \
    end \
    kyl_fifo_jobs #( \
        .DEPTH(SIZE) \
    ) u_``NAME ( \
        .rst_n     (rst_n), \
        .level     (FIFO.level), \
        .head_valid(FIFO.g_flops.head_valid), \
        .head_job  (FIFO.g_flops.head_data``FIELD), \
        .ring_level(FIFO.g_flops.ring_level), \
        .read_ptr  (FIFO.g_flops.g_ring.read_ptr), \
        .write_ptr (FIFO.g_flops.g_ring.write_ptr), \
        .ring_job  (NAME``_ring), \
        .count     (NAME``_count) \
    );

  `KYL_FIFO_JOBS(dispatch, u_table.u_source.u_dispatch_fifo, 8, .job)
  `KYL_FIFO_JOBS(soft_dispatch, u_table.u_source.u_soft_dispatch_fifo, NUM_SOFT * NUM_CTX, .job)
  `KYL_FIFO_JOBS(abort, u_table.u_source.u_abort_fifo, NUM_JOBS, )
  `KYL_FIFO_JOBS(read_queue, u_table.u_source.u_read_queue, NUM_JOBS, .job)
  `KYL_FIFO_JOBS(read_request, u_table.u_outq.u_read_fifo, 4, .job)
  `KYL_FIFO_JOBS(launch, u_table.u_outq.u_launch_fifo, 8, .job)
  `KYL_FIFO_JOBS(soft_launch, u_table.u_outq.u_soft_launch_fifo, 4, .job)
  `KYL_FIFO_JOBS(record, u_table.u_outq.u_cpl_fifo, 4, .record.job)
  `KYL_FIFO_JOBS(sent, u_cpl.u_queue, 2, .job)

  // job ids in the table's input registers of two entries, and the registers' own invariants
  `define KYL_SLICE_JOBS(NAME, SLICE) \
    logic [NUM_JOBS-1:0][3:0] NAME``_count; \
    always_comb begin \
      NAME``_count = '0; \
      if (SLICE.take_valid && SLICE.take_ready) NAME``_count[SLICE.take_data.job] += 4'd1; \
      for (int entry = 0; entry < 2; entry++) begin \
        if (2'(entry) < SLICE.count) begin \
          NAME``_count[SLICE.entries[(int'(SLICE.head) + entry) % 2].job] += 4'd1; \
        end \
      end \
    end \
    always_comb begin \
      if (rst_n) begin \
        assert (SLICE.count <= 2'd2); \
        assert (int'(SLICE.tail) == (int'(SLICE.head) + int'(SLICE.count)) % 2); \
        assert (!SLICE.in_ready || ((int'(SLICE.count) + int'(SLICE.take_ready)) < 2)); \
        assert (!SLICE.take_ready || (SLICE.count < 2'd2)); \
      end \
    end

  `KYL_SLICE_JOBS(read_done_slice, u_table.u_source.u_read_done_slice)
  `KYL_SLICE_JOBS(out_done_slice, u_table.u_source.u_out_done_slice)
  `KYL_SLICE_JOBS(llr_return_slice, u_table.u_source.u_llr_return_slice)

  logic [NUM_SOFT-1:0][NUM_JOBS-1:0][3:0] soft_slice_count;
  logic [NUM_HARD-1:0][NUM_JOBS-1:0][3:0] hard_slice_count;

  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_soft_slices
    `KYL_SLICE_JOBS(result, u_table.u_source.g_soft_slices[core].u_result_slice)
    `KYL_SLICE_JOBS(return, u_table.u_source.g_soft_slices[core].u_return_slice)
    assign soft_slice_count[core] = result_count | return_count;
    always_comb begin
      if (rst_n) begin
        for (int job = 0; job < NUM_JOBS; job++) begin
          assert ((result_count[job] == '0) || (return_count[job] == '0));
        end
      end
    end
  end

  for (genvar core = 0; core < NUM_HARD; core++) begin : g_hard_slices
    `KYL_SLICE_JOBS(result, u_table.u_source.g_hard_slices[core].u_result_slice)
    assign hard_slice_count[core] = result_count;
  end

  // what the table's input registers hold of each job, and in which state the job waits
  logic [NUM_JOBS-1:0][7:0] held_decode;
  logic [NUM_JOBS-1:0][7:0] held_soft;

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      held_decode[job] = 8'(out_done_slice_count[job]);
      held_soft[job] = 8'(llr_return_slice_count[job]);
      for (int core = 0; core < NUM_SOFT; core++) begin
        held_soft[job] += 8'(soft_slice_count[core][job]);
      end
      for (int core = 0; core < NUM_HARD; core++) begin
        held_decode[job] += 8'(hard_slice_count[core][job]);
      end
    end
  end

  // an out_done in its register names the pool of its decoder
  logic [NUM_JOBS-1:0] out_done_soft;

  always_comb begin
    out_done_soft = '0;
    if (u_table.u_source.u_out_done_slice.take_valid &&
        u_table.u_source.u_out_done_slice.take_ready &&
        (u_table.u_source.u_out_done_slice.take_data.decoder == DECODER_SOFT)) begin
      out_done_soft[u_table.u_source.u_out_done_slice.take_data.job] = 1'b1;
    end
    for (int entry = 0; entry < 2; entry++) begin
      if ((2'(entry) < u_table.u_source.u_out_done_slice.count) &&
          (u_table.u_source.u_out_done_slice.entries[(int'(
          u_table.u_source.u_out_done_slice.head) + entry) % 2].decoder == DECODER_SOFT)) begin
        out_done_soft[u_table.u_source.u_out_done_slice.entries[(int'(
            u_table.u_source.u_out_done_slice.head) + entry) % 2].job] = 1'b1;
      end
    end
  end

  job_state_e [NUM_JOBS-1:0] state;
  logic                      s1_valid;
  job_event_t                s1_event;
  logic                      s2_valid;
  job_id_t                   s2_job;
  job_outcome_t              s2_outcome;
  job_state_e                s1_state;
  job_state_e                s2_state;

  assign state      = u_table.u_state.job_state;
  assign s1_valid   = u_table.s1_valid;
  assign s1_event   = u_table.s1_event;
  assign s2_valid   = u_table.s2_valid;
  assign s2_job     = u_table.s2_job;
  assign s2_outcome = u_table.s2_outcome;

  // state in which each kind of event waits in stage 1
  always_comb begin
    case (s1_event.kind)
      EVENT_SUBMIT, EVENT_READ: s1_state = JOB_QUEUED;
      EVENT_READ_DONE: s1_state = JOB_READING;
      EVENT_DISPATCH, EVENT_HARD_RESULT: s1_state = JOB_CORE;
      EVENT_SOFT_DISPATCH, EVENT_SOFT_RESULT, EVENT_SOFT_RETURN: s1_state = JOB_SOFT;
      EVENT_ABORT: s1_state = JOB_ABORTING;
      EVENT_OUT_DONE:
      s1_state = (s1_event.out_done.decoder == DECODER_SOFT) ? JOB_SOFT : JOB_CORE;
      default: s1_state = JOB_FREE;
    endcase
  end

  assign s2_state = state[s2_job];

  // the completion record of stage 3 and the abort on its way to the abort queue
  logic    s3_valid;
  job_id_t s3_job;
  logic    abort_staged;
  job_id_t abort_staged_job;

  assign s3_valid         = u_table.s3_cpl_valid;
  assign s3_job           = u_table.s3_cpl_data.record.job;
  assign abort_staged     = u_table.u_source.staged_wake;
  assign abort_staged_job = u_table.u_source.staged_job;

  // a live job is in exactly one place unless it waits for a dispatch, and that place fits its
  // state
  logic [NUM_JOBS-1:0][7:0] places;
  logic [NUM_JOBS-1:0]      placed;

  always_comb begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      places[job] = 8'(dispatch_count[job]) + 8'(soft_dispatch_count[job]) +
          8'(abort_count[job]) + 8'(read_queue_count[job]) + 8'(read_request_count[job]) +
          8'(launch_count[job]) + 8'(soft_launch_count[job]) + 8'(record_count[job]) +
          8'(u_env.read_out[job]) + 8'(u_env.hard_held[job]) + 8'(u_env.soft_held[job]) +
          8'(read_done_slice_count[job]) + held_decode[job] + held_soft[job] +
          8'(s1_valid && (s1_event.job == job_id_t'(job))) +
          8'(s2_valid && (s2_job == job_id_t'(job))) +
          8'(s3_valid && (s3_job == job_id_t'(job))) +
          8'(abort_staged && (abort_staged_job == job_id_t'(job)));
      placed[job] = (state[job] != JOB_FREE) && (state[job] != JOB_READY) &&
          (state[job] != JOB_SOFT_READY);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        assert (places[job] == 8'(placed[job]));
        assert ((dispatch_count[job] == '0) || (state[job] == JOB_CORE));
        assert ((launch_count[job] == '0) || (state[job] == JOB_CORE));
        assert (!u_env.hard_held[job] || (state[job] == JOB_CORE));
        assert ((soft_dispatch_count[job] == '0) || (state[job] == JOB_SOFT));
        assert ((soft_launch_count[job] == '0) || (state[job] == JOB_SOFT));
        assert (!u_env.soft_held[job] || (state[job] == JOB_SOFT));
        assert ((abort_count[job] == '0) || (state[job] == JOB_ABORTING));
        assert ((read_queue_count[job] == '0) || (state[job] == JOB_QUEUED));
        assert ((read_request_count[job] == '0) || (state[job] == JOB_READING));
        assert (!u_env.read_out[job] || (state[job] == JOB_READING));
        assert ((read_done_slice_count[job] == '0) || (state[job] == JOB_READING));
        assert ((held_soft[job] == '0) || (state[job] == JOB_SOFT));
        assert ((held_decode[job] == '0) || (state[job] ==
                                           (out_done_soft[job] ? JOB_SOFT : JOB_CORE)));
        assert ((record_count[job] == '0) || (state[job] == JOB_DONE));
        assert (!(s3_valid && (s3_job == job_id_t'(job))) || (state[job] == JOB_DONE));
        assert (!(abort_staged && (abort_staged_job == job_id_t'(job))) ||
                (state[job] == JOB_ABORTING));
        assert (state[job] <= JOB_SOFT);
        // a job eligible in the cycle before and not dispatched then is still eligible, or its
        // abort waits in the register for a dispatch of the cycle
        assert (!u_env.hard_eligible_last[job] ||
                (u_env.hard_dispatch_last && (u_env.hard_dispatch_last_job == job_id_t'(job))) ||
                (state[job] == JOB_READY) ||
                (abort_staged && (abort_staged_job == job_id_t'(job))));
        assert (!u_env.soft_eligible_last[job] ||
                (u_env.soft_dispatch_last && (u_env.soft_dispatch_last_job == job_id_t'(job))) ||
                (state[job] == JOB_SOFT_READY) ||
                (abort_staged && (abort_staged_job == job_id_t'(job))));
        assert (!(u_env.hard_eligible_last[job] && u_env.soft_eligible_last[job]));
        assert (u_table.hard_eligible[job] == (state[job] == JOB_READY));
        assert (u_table.soft_eligible[job] == (state[job] == JOB_SOFT_READY));
      end
      assert (!u_env.hard_dispatch_last || (state[u_env.hard_dispatch_last_job] == JOB_CORE));
      assert (!u_env.soft_dispatch_last || (state[u_env.soft_dispatch_last_job] == JOB_SOFT));
      assert (!s1_valid || (state[s1_event.job] == s1_state));
      // each outcome of stage 2 moves the job to exactly one place or makes it eligible
      if (s2_valid) begin
        assert ((s2_state == JOB_QUEUED) || (s2_state == JOB_READING) || (s2_state == JOB_CORE) ||
                (s2_state == JOB_SOFT) || (s2_state == JOB_ABORTING));
        if (s2_outcome.launch) begin
          assert (!s2_outcome.soft_launch && !s2_outcome.read && !s2_outcome.enqueue &&
                  !s2_outcome.complete && !s2_outcome.set_state && !s2_outcome.abortable &&
                  (s2_state == JOB_CORE));
        end else if (s2_outcome.soft_launch) begin
          assert (!s2_outcome.read && !s2_outcome.enqueue && !s2_outcome.complete &&
                  !s2_outcome.set_state && !s2_outcome.abortable && (s2_state == JOB_SOFT));
        end else if (s2_outcome.read) begin
          assert (!s2_outcome.enqueue && !s2_outcome.complete && s2_outcome.set_state &&
                  (s2_outcome.next_state == JOB_READING) && s2_outcome.abortable &&
                  (s2_state == JOB_QUEUED));
        end else if (s2_outcome.enqueue) begin
          assert (!s2_outcome.complete);
          if (s2_outcome.set_state) begin
            assert ((s2_outcome.next_state == JOB_QUEUED) && s2_outcome.abortable &&
                    (s2_state == JOB_SOFT));
          end else begin
            assert (!s2_outcome.abortable && (s2_state == JOB_QUEUED));
          end
        end else if (s2_outcome.complete) begin
          assert (s2_outcome.set_state && !s2_outcome.abortable &&
                  (s2_outcome.next_state == JOB_DONE));
        end else begin
          assert (s2_outcome.set_state && s2_outcome.abortable &&
                  ((s2_outcome.next_state == JOB_READY) ||
                   (s2_outcome.next_state == JOB_SOFT_READY)));
        end
      end
      assert (!u_cpl.port_done || u_cpl.head_valid);
      // the registered room of the completion queue never exceeds its free entries
      assert (!u_cpl.room || (32'(u_cpl.queue_level) < 32'(CFG.cpl_fifo_depth)));
    end
  end


`ifdef KYL_PROVE_REFERENCES
  // every job's release names the profile and banks its admission counted, exactly once
  job_id_t                     last_job;
  prof_idx_t                   last_profile;
  kyl_binding_t                last_binding;
  logic                        last_valid;
  logic         [NUM_JOBS-1:0] counted;
  prof_idx_t    [NUM_JOBS-1:0] counted_profile;
  kyl_binding_t [NUM_JOBS-1:0] counted_binding;
  logic                        record_leaves;

  assign record_leaves = record_valid && record_ready;

  always_ff @(posedge clk) begin
    last_job     <= sub_data.job;
    last_profile <= sub_data.profile;
    last_binding <= '{
        profile_bank: cur_profile_bank[sub_data.profile],
        profile_gen: cur_profile_gen[sub_data.profile],
        llr_bank: cur_llr_bank,
        retry_bank: cur_retry_bank
    };
    last_valid   <= sub_valid && prof_valid[sub_data.profile] && (state[sub_data.job] == JOB_FREE);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted <= '0;
    end else begin
      if (record_leaves) counted[record.job] <= 1'b0;
      if (ref_inc_valid) begin
        counted[last_job]         <= 1'b1;
        counted_profile[last_job] <= ref_inc_profile;
        counted_binding[last_job] <= ref_inc_binding;
      end
    end
  end

  // the fields that a reference depends on, as stored for a job
  function automatic logic fields_match(job_id_t job, logic rejected, prof_idx_t profile,
                                        kyl_binding_t binding);
    return (rejected == !counted[job]) &&
        (!counted[job] || ((profile == counted_profile[job]) && (binding == counted_binding[job])));
  endfunction

  job_entry_t [NUM_JOBS-1:0] payload;
  job_entry_t                stored;
  logic                      s1_submit;
  logic                      s2_submit;

  for (genvar job = 0; job < NUM_JOBS; job++) begin : g_payload
    assign payload[job] = u_table.u_payload.memory[job];
  end

  assign stored    = u_table.stored;
  assign s1_submit = s1_valid && (s1_event.kind == EVENT_SUBMIT);
  assign s2_submit = s2_valid && s2_outcome.enqueue && !s2_outcome.set_state;

  // the job table's completion queue entry, field for field
  typedef struct packed {
    kyl_cpl_t                record;
    group_t                  track_group;
    logic                    track_en;
    level_t                  read_shift;
    logic                    counted;
    prof_idx_t               profile;
    kyl_binding_t            binding;
    logic [SLOT_COUNT_W-1:0] slot_count;
    slot_t [2:0]             slots;
  } record_entry_t;

  localparam int unsigned RECORD_RING = 3;

  record_entry_t       record_head;
  record_entry_t [3:0] record_entries;
  logic [1:0]          record_read_ptr;
  logic [1:0]          record_ring_level;

  assign record_head       = u_table.u_outq.u_cpl_fifo.g_flops.head_data;
  assign record_read_ptr   = u_table.u_outq.u_cpl_fifo.g_flops.g_ring.read_ptr;
  assign record_ring_level = u_table.u_outq.u_cpl_fifo.g_flops.ring_level;

  for (genvar entry = 0; entry < 4; entry++) begin : g_record_ring
    assign record_entries[entry] = u_table.u_outq.u_cpl_fifo.g_flops.g_ring.ring[entry];
  end

  always_comb begin
    if (rst_n) begin
      // an admission is counted once, with the banks current when it was submitted
      assert (!ref_inc_valid || (last_valid && !counted[last_job] &&
                                 (ref_inc_profile == last_profile) &&
                                 (ref_inc_binding == last_binding)));
      // a release names the counted banks of the job whose record leaves, and every counted
      // job is released
      assert (!ref_dec_valid || (record_leaves && counted[record.job] &&
                                 (ref_dec_profile == counted_profile[record.job]) &&
                                 (ref_dec_binding.profile_bank ==
                                  counted_binding[record.job].profile_bank) &&
                                 (ref_dec_binding.llr_bank == counted_binding[record.job].llr_bank) &&
                                 (ref_dec_binding.retry_bank ==
                                  counted_binding[record.job].retry_bank)));
      assert (!(record_leaves && counted[record.job]) || ref_dec_valid);
      // helpers: where the counted fields are kept
      for (int job = 0; job < NUM_JOBS; job++) begin
        assert (!counted[job] || (state[job] != JOB_FREE));
        if ((state[job] != JOB_FREE) && !(s1_submit && (s1_event.job == job_id_t'(job))) &&
            !(s2_submit && (s2_job == job_id_t'(job)))) begin
          assert (fields_match(job_id_t'(job), payload[job].rejected, payload[job].profile,
                               payload[job].binding));
        end
      end
      assert (!s1_submit || !counted[s1_event.job]);
      assert (!s1_valid || s1_submit ||
              fields_match(s1_event.job, stored.rejected, stored.profile, stored.binding));
      assert (!s2_valid || fields_match(s2_job, s2_outcome.entry.rejected,
                                        s2_outcome.entry.profile, s2_outcome.entry.binding));
      assert (!s2_submit || s2_outcome.write);
      cover (ref_dec_valid);
      assert (!u_table.u_outq.u_cpl_fifo.g_flops.head_valid ||
              fields_match(record_head.record.job, !record_head.counted, record_head.profile,
                           record_head.binding));
      assert (!s3_valid || fields_match(s3_job, !u_table.s3_cpl_data.counted,
                                        u_table.s3_cpl_data.profile, u_table.s3_cpl_data.binding));
      for (int entry = 0; entry < RECORD_RING; entry++) begin
        if (2'(entry) < record_ring_level) begin
          assert (fields_match(record_entries[(int'(record_read_ptr) + entry) % RECORD_RING].record.job,
                               !record_entries[(int'(record_read_ptr) + entry) % RECORD_RING].counted,
                               record_entries[(int'(record_read_ptr) + entry) % RECORD_RING].profile,
                               record_entries[(int'(record_read_ptr) + entry) % RECORD_RING].binding));
        end
      end
    end
  end
`endif

`ifdef KYL_PROVE_REFERENCES
  // The submission in stage 1 is the one that the harness recorded in the cycle before. With it
  // the invariant is inductive in one step.
  always_comb begin
    if (rst_n) begin
      if (s1_submit) begin
        assert (s1_event.job == last_job);
        assert (u_table.s1_sub.profile == last_profile);
        assert (s1_event.binding == last_binding);
        assert (s1_event.prof_valid == last_valid);
      end
    end
  end
`endif

`ifdef KYL_PROVE_COMPLETION
  // one job followed through its lives
  job_id_t    chosen_first;
  logic       chosen_live;
  logic       admit;
  logic       record_taken;
  logic       port_fire;
  logic       duplicate_seen;
  logic       duplicate_expected;
  logic [1:0] unsent;

  always_ff @(posedge clk) chosen_first <= chosen;

  assign admit        = sub_valid && (sub_data.job == chosen) && !chosen_live;
  assign record_taken = record_valid && record_ready && (record.job == chosen);
  assign port_fire    = port_valid && port_ready && (port_data.job == chosen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_live        <= 1'b0;
      unsent             <= '0;
      duplicate_expected <= 1'b0;
    end else begin
      if (admit) chosen_live <= 1'b1;
      else if (record_taken) chosen_live <= 1'b0;
      unsent <= unsent + 2'(record_taken) - 2'(port_fire);
      duplicate_expected <= sub_valid && (sub_data.job == chosen) && chosen_live;
    end
  end

  assign duplicate_seen = evt_dup && (dup_job == chosen);

  always_comb begin
    if (rst_n) begin
      assume (chosen == chosen_first);
    end
  end

  always_comb begin
    if (rst_n) begin
      // one record per admission, and none for a job that is not live
      assert (!record_taken || chosen_live);
      // the completion port sends only records that were queued, each once
      assert (!port_fire || (unsent != '0));
      // a submission is refused exactly while the job is live
      assert (duplicate_seen == duplicate_expected);
      // helpers: the followed job as the table and the queue hold it
      assert (chosen_live == (state[chosen] != JOB_FREE));
      assert (32'(unsent) == 32'(sent_count[chosen]) -
              32'(u_cpl.port_done && (u_cpl.head.job == chosen)));
    end
  end

  // reached in the cover run
  always_comb begin
    if (rst_n) begin
      cover (port_fire);
      cover (duplicate_seen);
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      assume (!ring_rsp_valid || (ring_writes != '0));
    end
  end

endmodule
