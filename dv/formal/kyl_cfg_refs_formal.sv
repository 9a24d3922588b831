module kyl_cfg_refs_formal
  import kyl_pkg::*;
(
    input logic                                            clk,
    input logic                                            tbl_req_valid,
    input kyl_tbl_write_t                                  tbl_req,
    input logic                                            commit_req_valid,
    input logic           [             2:0]               commit_req_table,
    input kyl_prof_hdr_t  [NUM_PROFILES-1:0][NUM_BANKS-1:0] prof_hdr,
    input logic                                            admit_valid,
    input job_id_t                                         admit_job,
    input prof_idx_t                                       admit_profile,
    input logic                                            release_valid,
    input job_id_t                                         release_job,
    input logic           [   NUM_CORES-1:0]               core_enable,
    input logic           [   NUM_CORES-1:0]               core_idle
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic                    tbl_req_ack;
  logic                    tbl_req_refused;
  logic                    commit_req_ack;
  logic                    commit_req_refused;
  logic [NUM_TABLES-1:0]   cur_bank;
  gen_t [NUM_PROFILES-1:0] cur_gen;
  logic [NUM_PROFILES-1:0] prof_valid;
  logic                    ref_inc_valid;
  prof_idx_t               ref_inc_profile;
  kyl_binding_t            ref_inc_binding;
  logic                    ref_dec_valid;
  prof_idx_t               ref_dec_profile;
  kyl_binding_t            ref_dec_binding;
  logic                    commit_valid;
  prof_idx_t               commit_profile;
  logic                    commit_bank;

  kyl_cfg_mgr u_cfg (
      .clk               (clk),
      .rst_n             (rst_n),
      .tbl_req_valid     (tbl_req_valid),
      .tbl_req           (tbl_req),
      .tbl_req_ack       (tbl_req_ack),
      .tbl_req_refused   (tbl_req_refused),
      .commit_req_valid  (commit_req_valid),
      .commit_req_table  (commit_req_table),
      .commit_req_ack    (commit_req_ack),
      .commit_req_refused(commit_req_refused),
      .refcount_table    ('0),
      .refcount_bank     (1'b0),
      .refcount_value    (),
      .cur_bank          (cur_bank),
      .cur_gen           (cur_gen),
      .prof_valid        (prof_valid),
      .ref_inc_valid     (ref_inc_valid),
      .ref_inc_profile   (ref_inc_profile),
      .ref_inc_binding   (ref_inc_binding),
      .ref_dec_valid     (ref_dec_valid),
      .ref_dec_profile   (ref_dec_profile),
      .ref_dec_binding   (ref_dec_binding),
      .store_valid       (),
      .store             (),
      .prof_hdr          (prof_hdr),
      .commit_valid      (commit_valid),
      .commit_profile    (commit_profile),
      .commit_bank       (commit_bank),
      .class_weight      (),
      .aging_shift       (),
      .soft_share        (),
      .credit_window     (),
      .class_mask        (),
      .core_enable       (core_enable),
      .core_enabled      (),
      .core_idle         (core_idle),
      .dispatch_pending  ('0),
      .load_pending      ('0),
      .core_online       (),
      .core_draining     (),
      .drain_done        ()
  );

  // jobs as the job table binds and releases them: banks sampled at admission, the increment
  // one cycle later, the decrement with the record, for a job that passed its checks
  logic                        pending;
  job_id_t                     pending_job;
  prof_idx_t                   pending_profile;
  kyl_binding_t                pending_binding;
  logic         [NUM_JOBS-1:0] held;
  prof_idx_t    [NUM_JOBS-1:0] held_profile;
  kyl_binding_t [NUM_JOBS-1:0] held_binding;
  logic                        admit;
  logic                        release_job_now;

  assign admit = admit_valid && !held[admit_job] && !(pending && (pending_job == admit_job)) &&
      prof_valid[admit_profile];
  assign release_job_now = release_valid && held[release_job];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      held    <= '0;
    end else begin
      pending <= admit;
      if (admit) begin
        pending_job     <= admit_job;
        pending_profile <= admit_profile;
        pending_binding <= '{
            profile_bank: cur_bank[admit_profile],
            profile_gen: cur_gen[admit_profile],
            llr_bank: cur_bank[TABLE_LLR],
            retry_bank: cur_bank[TABLE_RETRY]
        };
      end
      if (release_job_now) held[release_job] <= 1'b0;
      if (pending) begin
        held[pending_job]         <= 1'b1;
        held_profile[pending_job] <= pending_profile;
        held_binding[pending_job] <= pending_binding;
      end
    end
  end

  assign ref_inc_valid   = pending;
  assign ref_inc_profile = pending_profile;
  assign ref_inc_binding = pending_binding;
  assign ref_dec_valid   = release_job_now;
  assign ref_dec_profile = held_profile[release_job];
  assign ref_dec_binding = held_binding[release_job];

  // live jobs bound to each bank, counting one on its way
  logic [NUM_PROFILES-1:0][NUM_BANKS-1:0][7:0] profile_jobs;
  logic [NUM_BANKS-1:0][7:0]                   llr_jobs;
  logic [NUM_BANKS-1:0][7:0]                   retry_jobs;
  logic [NUM_PROFILES-1:0][NUM_BANKS-1:0]      profile_incoming;
  logic [NUM_BANKS-1:0]                        llr_incoming;
  logic [NUM_BANKS-1:0]                        retry_incoming;

  always_comb begin
    profile_jobs     = '0;
    llr_jobs         = '0;
    retry_jobs       = '0;
    profile_incoming = '0;
    llr_incoming     = '0;
    retry_incoming   = '0;
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (held[job]) begin
        profile_jobs[held_profile[job]][held_binding[job].profile_bank] += 8'd1;
        llr_jobs[held_binding[job].llr_bank] += 8'd1;
        retry_jobs[held_binding[job].retry_bank] += 8'd1;
      end
    end
    if (pending) begin
      profile_incoming[pending_profile][pending_binding.profile_bank] = 1'b1;
      llr_incoming[pending_binding.llr_bank] = 1'b1;
      retry_incoming[pending_binding.retry_bank] = 1'b1;
    end
  end

  // Table words and commits come from the register slave, one access at a time. A request is
  // held until its answer and falls at the edge that ends the answer cycle, and the next one
  // rises no sooner than the end of the setup cycle that follows.
  logic           request_done;
  logic           request_open;
  logic           tbl_before;
  logic           commit_before;
  kyl_tbl_write_t tbl_req_before;
  logic [2:0]     commit_table_before;
  logic           commit_taken;

  assign request_done = (tbl_req_valid && tbl_req_ack) || (commit_req_valid && commit_req_ack);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_open  <= 1'b0;
      tbl_before    <= 1'b0;
      commit_before <= 1'b0;
      commit_taken  <= 1'b0;
    end else begin
      request_open        <= request_done;
      tbl_before          <= tbl_req_valid && !tbl_req_ack;
      commit_before       <= commit_req_valid && !commit_req_ack;
      tbl_req_before      <= tbl_req;
      commit_table_before <= commit_req_table;
      commit_taken        <= u_cfg.commit_accept;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(tbl_req_valid && commit_req_valid));
      assume (!request_open || !(tbl_req_valid || commit_req_valid));
      assume (!tbl_before || (tbl_req_valid && (tbl_req == tbl_req_before)));
      assume (!commit_before || (commit_req_valid && (commit_req_table == commit_table_before)));
    end
  end

  // write and commit checks, in the cycle of the manager's decision
  logic       write_accept;
  logic [2:0] write_table;
  logic       write_bank_used;
  logic       commit_bank_used;

  assign write_accept = u_cfg.write_accept;
  assign write_table  = 3'(tbl_req.table_id);

  always_comb begin
    write_bank_used = 1'b0;
    if (write_table < 3'(NUM_PROFILES)) begin
      write_bank_used = (profile_jobs[write_table[1:0]][tbl_req.bank] != '0) ||
          profile_incoming[write_table[1:0]][tbl_req.bank];
    end else if (write_table == 3'(TABLE_LLR)) begin
      write_bank_used = (llr_jobs[tbl_req.bank] != '0) || llr_incoming[tbl_req.bank];
    end else if (write_table == 3'(TABLE_RETRY)) begin
      write_bank_used = (retry_jobs[tbl_req.bank] != '0) || retry_incoming[tbl_req.bank];
    end
  end

  assign commit_bank_used = (profile_jobs[commit_profile][commit_bank] != '0) ||
      profile_incoming[commit_profile][commit_bank];

  // the manager registers the updates on entry, so its counts follow the jobs a cycle late
  logic [NUM_PROFILES-1:0][NUM_BANKS-1:0][7:0] profile_counted;
  logic [NUM_BANKS-1:0][7:0]                   llr_counted;
  logic [NUM_BANKS-1:0][7:0]                   retry_counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      profile_counted <= '0;
      llr_counted     <= '0;
      retry_counted   <= '0;
    end else begin
      profile_counted <= profile_jobs;
      llr_counted     <= llr_jobs;
      retry_counted   <= retry_jobs;
    end
  end

  always_comb begin
    if (rst_n) begin
      // every count equals the live jobs bound to its bank a cycle before, and the count after
      // the registered update equals them now
      for (int profile = 0; profile < NUM_PROFILES; profile++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          assert (u_cfg.prof_refs[profile][bank] == profile_counted[profile][bank]);
          assert (u_cfg.prof_refs_next[profile][bank] == profile_jobs[profile][bank]);
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        assert (u_cfg.llr_refs[bank] == llr_counted[bank]);
        assert (u_cfg.retry_refs[bank] == retry_counted[bank]);
        assert (u_cfg.llr_refs_next[bank] == llr_jobs[bank]);
        assert (u_cfg.retry_refs_next[bank] == retry_jobs[bank]);
      end
      // a bank is written only while no job holds it and it is not current
      assert (!write_accept || (!write_bank_used && (cur_bank[write_table] != tbl_req.bank)));
      // caches are dropped only for a bank that no job holds
      assert (!commit_valid || !commit_bank_used);
      cover (write_accept && (write_table == 3'(TABLE_PROFILE1)));
      cover (commit_valid && (ref_dec_valid || ref_inc_valid));
    end
  end

  // helper invariants for the induction: a job binds to the current banks of its admission,
  // and only to a valid profile bank, whose validity the manager keeps beside the bank
  always_comb begin
    if (rst_n) begin
      assert (!pending || commit_taken ||
              ((pending_binding.profile_bank == cur_bank[pending_profile]) &&
               (pending_binding.llr_bank == cur_bank[TABLE_LLR]) &&
               (pending_binding.retry_bank == cur_bank[TABLE_RETRY])));
      assert (!pending || u_cfg.bank_valid[pending_profile][pending_binding.profile_bank]);
      for (int profile = 0; profile < NUM_PROFILES; profile++) begin
        assert (prof_valid[profile] == u_cfg.bank_valid[profile][cur_bank[profile]]);
      end
      for (int job = 0; job < NUM_JOBS; job++) begin
        assert (!held[job] || u_cfg.bank_valid[held_profile[job]][held_binding[job].profile_bank]);
      end
    end
  end

endmodule
