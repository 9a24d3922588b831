module kyl_cfg_mgr
  import kyl_pkg::*;
#(
    localparam int unsigned REF_W = 8,
    localparam int unsigned TABLE_ID_W = 3,
    localparam int unsigned WEIGHT_W = 8,
    localparam int unsigned SHARE_W = 8,
    localparam int unsigned WINDOW_W = 8,
    localparam int unsigned AGING_W = 4,
    localparam int unsigned MASK_W = NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // requests from the registers
    input  logic                            tbl_req_valid,
    input  kyl_tbl_write_t                  tbl_req,
    output logic                            tbl_req_ack,
    output logic                            tbl_req_refused,
    input  logic                            commit_req_valid,
    input  logic           [TABLE_ID_W-1:0] commit_req_table,
    output logic                            commit_req_ack,
    output logic                            commit_req_refused,
    input  logic           [TABLE_ID_W-1:0] refcount_table,
    input  logic                            refcount_bank,
    output logic           [     REF_W-1:0] refcount_value,

    // binding of new jobs
    output logic         [  NUM_TABLES-1:0] cur_bank,
    output gen_t         [NUM_PROFILES-1:0] cur_gen,
    output logic         [NUM_PROFILES-1:0] prof_valid,
    input  logic                            ref_inc_valid,
    input  prof_idx_t                       ref_inc_profile,
    input  kyl_binding_t                    ref_inc_binding,
    input  logic                            ref_dec_valid,
    input  prof_idx_t                       ref_dec_profile,
    input  kyl_binding_t                    ref_dec_binding,

    // profile store
    output logic                                             store_valid,
    output kyl_tbl_write_t                                   store,
    input  kyl_prof_hdr_t  [NUM_PROFILES-1:0][NUM_BANKS-1:0] prof_hdr,

    // commit broadcast to the schedule caches
    output logic      commit_valid,
    output prof_idx_t commit_profile,
    output logic      commit_bank,

    // current scheduling table
    output logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight,
    output logic [    AGING_W-1:0]               aging_shift,
    output logic [    SHARE_W-1:0]               soft_share,
    output logic [   WINDOW_W-1:0]               credit_window,
    output logic [  NUM_CORES-1:0][  MASK_W-1:0] class_mask,

    // core drains
    input  logic [NUM_CORES-1:0] core_enable,
    output logic [NUM_CORES-1:0] core_enabled,
    input  logic [NUM_CORES-1:0] core_idle,
    input  logic [NUM_CORES-1:0] dispatch_pending,
    input  logic [NUM_CORES-1:0] load_pending,
    output logic [NUM_CORES-1:0] core_online,
    output logic [NUM_CORES-1:0] core_draining,
    output logic [NUM_CORES-1:0] drain_done
);

  localparam int unsigned LLR_WORDS = NUM_LLR_MAPS;
  localparam int unsigned RETRY_WORDS = 2 * NUM_RETRY;
  localparam int unsigned SCHED_WORDS = 2;
  localparam int unsigned SETTLE_W = 2;
  localparam int unsigned TABLE_SLOTS = 2 ** TABLE_ID_W;
  localparam logic [TABLE_ID_W-1:0] TABLE_LLR_ID = TABLE_ID_W'(TABLE_LLR);
  localparam logic [TABLE_ID_W-1:0] TABLE_RETRY_ID = TABLE_ID_W'(TABLE_RETRY);
  localparam logic [TABLE_ID_W-1:0] TABLE_SCHED_ID = TABLE_ID_W'(TABLE_SCHED);

  // scheduling table reset values
  localparam logic [SHARE_W-1:0] SHARE_RESET = SHARE_W'(64);
  localparam logic [WINDOW_W-1:0] WINDOW_RESET = WINDOW_W'(16);
  localparam logic [AGING_W-1:0] AGING_RESET = AGING_W'(4);

  logic             [NUM_PROFILES-1:0][  NUM_BANKS-1:0]               bank_valid;
  gen_t             [NUM_PROFILES-1:0][  NUM_BANKS-1:0]               generation;
  logic             [NUM_PROFILES-1:0][  NUM_BANKS-1:0]               header_ok;
  logic             [NUM_PROFILES-1:0][  NUM_BANKS-1:0][   REF_W-1:0] prof_refs;
  logic             [   NUM_BANKS-1:0][      REF_W-1:0]               llr_refs;
  logic             [   NUM_BANKS-1:0][      REF_W-1:0]               retry_refs;
  logic             [ TABLE_SLOTS-1:0]                                cur_bank_slots;
  logic             [    SETTLE_W-1:0]                                settle;

  logic             [  TABLE_ID_W-1:0]                                write_table;
  logic                                                               write_is_profile;
  logic                                                               write_current;
  logic                                                               write_index_ok;
  logic             [       REF_W-1:0]                                write_refs;
  logic                                                               write_check;
  logic                                                               write_refused;
  logic                                                               write_accept;
  logic                                                               commit_is_profile;
  logic                                                               commit_target;
  logic                                                               commit_check;
  logic                                                               commit_refused;
  logic                                                               commit_accept;
  prof_idx_t                                                          write_profile;
  prof_idx_t                                                          commit_prof;

  logic             [   NUM_BANKS-1:0][NUM_CLASSES-1:0][WEIGHT_W-1:0] weight_bank;
  logic             [   NUM_BANKS-1:0][    AGING_W-1:0]               aging_bank;
  logic             [   NUM_BANKS-1:0][    SHARE_W-1:0]               share_bank;
  logic             [   NUM_BANKS-1:0][   WINDOW_W-1:0]               window_bank;
  logic             [   NUM_BANKS-1:0][  NUM_CORES-1:0][  MASK_W-1:0] mask_bank;
  kyl_sched_word0_t                                                   sched_word0;
  kyl_sched_word1_t                                                   sched_word1;
  logic             [   NUM_CORES-1:0]                                drain_ready;
  logic             [   NUM_CORES-1:0]                                enabled_before;
  logic             [   NUM_CORES-1:0]                                idle_seen;
  logic             [   NUM_CORES-1:0]                                dispatch_seen;
  logic             [   NUM_CORES-1:0]                                load_seen;
  logic                                                               unused_fields;

  // profile header rules of a commit
  function automatic logic header_valid(kyl_prof_hdr_t header);
    kyl_prof_hdr0_t        hdr0;
    kyl_prof_hdr1_t        hdr1;
    logic           [15:0] code_bits;
    logic           [13:0] info_bytes;
    logic           [13:0] need_bytes;
    logic                  bad;
    logic                  unused_header;
    hdr0 = header.hdr0;
    hdr1 = header.hdr1;
    unused_header = ^{hdr0.reserved, hdr1.reserved, hdr1.bf_weight, hdr1.ms_offset};
    case (hdr0.z_sel)
      Z_64: begin
        code_bits  = {2'b0, hdr0.nb, 6'b0};
        info_bytes = {3'b0, hdr0.kb, 3'b0};
      end
      Z_128: begin
        code_bits  = {1'b0, hdr0.nb, 7'b0};
        info_bytes = {2'b0, hdr0.kb, 4'b0};
      end
      default: begin
        code_bits  = {hdr0.nb, 8'b0};
        info_bytes = {1'b0, hdr0.kb, 5'b0};
      end
    endcase
    need_bytes = 14'(hdr0.user_bytes) + 14'(hdr0.meta_bytes) + 14'd4;
    bad = (hdr0.z_sel > Z_256);
    bad |= (hdr0.mb == '0) || (hdr0.mb > 5'(MAX_MB));
    bad |= (hdr0.nb == '0) || (hdr0.nb > 8'(MAX_NB));
    bad |= (code_bits > 16'(MAX_N));
    bad |= (hdr0.kb == '0) || (hdr0.kb >= hdr0.nb);
    bad |= (hdr0.soft_count == '0) || (hdr0.soft_count > 11'(MAX_CIRC));
    bad |= (hdr0.hard_words == '0) || (hdr0.hard_words > 10'(MAX_HARD_WORDS));
    bad |= (hdr1.sweep_limit == '0) || (hdr1.sweep_limit > 5'(MAX_SWEEPS));
    for (int t = 0; t < NUM_THRESH; t++) begin
      bad |= (hdr1.thresholds[t] == '0);
    end
    bad |= (info_bytes < need_bytes);
    return !bad;
  endfunction

  // headers checked one cycle ahead of any commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_ok <= '0;
    end else begin
      for (int p = 0; p < NUM_PROFILES; p++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          header_ok[p][b] <= header_valid(prof_hdr[p][b]);
        end
      end
    end
  end

  // reference updates from the job table, registered on entry
  logic         inc_valid;
  prof_idx_t    inc_profile;
  kyl_binding_t inc_binding;
  logic         dec_valid;
  prof_idx_t    dec_profile;
  kyl_binding_t dec_binding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid   <= 1'b0;
      inc_profile <= '0;
      inc_binding <= '0;
      dec_valid   <= 1'b0;
      dec_profile <= '0;
      dec_binding <= '0;
    end else begin
      inc_valid   <= ref_inc_valid;
      inc_profile <= ref_inc_profile;
      inc_binding <= ref_inc_binding;
      dec_valid   <= ref_dec_valid;
      dec_profile <= ref_dec_profile;
      dec_binding <= ref_dec_binding;
    end
  end

  // reference counts, an increment and a decrement of one bank cancel
  function automatic logic [REF_W-1:0] count_step(logic [REF_W-1:0] count, logic up, logic down);
    if (up && !down) begin
      return count + 1'b1;
    end else if (down && !up) begin
      return count - 1'b1;
    end
    return count;
  endfunction

  // The table word check uses these counts and sees a pulse from the cycle after it. REFCOUNT
  // reads a register of them and shows a pulse from the second cycle after it.
  logic [NUM_PROFILES-1:0][NUM_BANKS-1:0][REF_W-1:0] prof_refs_next;
  logic [   NUM_BANKS-1:0][    REF_W-1:0]            llr_refs_next;
  logic [   NUM_BANKS-1:0][    REF_W-1:0]            retry_refs_next;

  always_comb begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        prof_refs_next[p][b] = count_step(
          prof_refs[p][b],
          inc_valid && (inc_profile == PROF_W'(p)) && (inc_binding.profile_bank == 1'(b)),
          dec_valid && (dec_profile == PROF_W'(p)) && (dec_binding.profile_bank == 1'(b))
        );
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      llr_refs_next[b] = count_step(
        llr_refs[b],
        inc_valid && (inc_binding.llr_bank == 1'(b)),
        dec_valid && (dec_binding.llr_bank == 1'(b))
      );
      retry_refs_next[b] = count_step(
        retry_refs[b],
        inc_valid && (inc_binding.retry_bank == 1'(b)),
        dec_valid && (dec_binding.retry_bank == 1'(b))
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_refs  <= '0;
      llr_refs   <= '0;
      retry_refs <= '0;
    end else begin
      prof_refs  <= prof_refs_next;
      llr_refs   <= llr_refs_next;
      retry_refs <= retry_refs_next;
    end
  end

  // ids past the last table read bank 0
  assign cur_bank_slots = TABLE_SLOTS'(cur_bank);

  // table write check
  assign write_table = TABLE_ID_W'(tbl_req.table_id);
  assign write_is_profile = (write_table < TABLE_ID_W'(NUM_PROFILES));
  assign write_profile = write_table[PROF_W-1:0];
  assign write_current    = (write_table < TABLE_ID_W'(NUM_TABLES)) &&
      (cur_bank_slots[write_table] == tbl_req.bank);

  always_comb begin
    write_refs     = '0;
    write_index_ok = 1'b0;
    if (write_is_profile) begin
      write_refs     = prof_refs_next[write_profile][tbl_req.bank];
      write_index_ok = 1'b1;
    end else if (write_table == TABLE_LLR_ID) begin
      write_refs     = llr_refs_next[tbl_req.bank];
      write_index_ok = (tbl_req.index < PS_INDEX_W'(LLR_WORDS));
    end else if (write_table == TABLE_RETRY_ID) begin
      write_refs     = retry_refs_next[tbl_req.bank];
      write_index_ok = (tbl_req.index < PS_INDEX_W'(RETRY_WORDS));
    end else if (write_table == TABLE_SCHED_ID) begin
      write_index_ok = (tbl_req.index < PS_INDEX_W'(SCHED_WORDS));
    end
  end

  // A request is checked in its first cycle and answered from flops in the next one, in which
  // the register slave ends it. The request is still high in that cycle and is not checked again.
  assign write_check   = tbl_req_valid && !tbl_req_ack;
  assign write_refused = !write_index_ok || write_current || (write_refs != '0);
  assign write_accept  = write_check && !write_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_req_ack     <= 1'b0;
      tbl_req_refused <= 1'b0;
    end else begin
      tbl_req_ack     <= write_check;
      tbl_req_refused <= write_refused;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid <= 1'b0;
      store       <= '0;
    end else begin
      store_valid <= write_accept && (write_table < TABLE_SCHED_ID);
      if (write_accept) begin
        store <= tbl_req;
      end
    end
  end

  // a commit waits until a header just written has reached header_ok
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= '0;
    end else begin
      settle <= {settle[SETTLE_W-2:0], write_accept};
    end
  end

  // commit
  assign commit_is_profile = (commit_req_table < TABLE_ID_W'(NUM_PROFILES));
  assign commit_prof = commit_req_table[PROF_W-1:0];
  assign commit_target      = (commit_req_table < TABLE_ID_W'(NUM_TABLES)) ?
      !cur_bank_slots[commit_req_table] : 1'b0;
  assign commit_check = commit_req_valid && !commit_req_ack && (settle == '0);
  assign commit_refused = (commit_req_table >= TABLE_ID_W'(NUM_TABLES)) ||
      (commit_is_profile && !header_ok[commit_prof][commit_target]);
  assign commit_accept = commit_check && !commit_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_req_ack     <= 1'b0;
      commit_req_refused <= 1'b0;
    end else begin
      commit_req_ack     <= commit_check;
      commit_req_refused <= commit_refused;
    end
  end

  // A commit takes effect at the edge that ends its check, so the banks and everything read
  // from them move before the cycle of the answer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_bank <= '0;
    end else begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        if (commit_accept && (commit_req_table == TABLE_ID_W'(t))) begin
          cur_bank[t] <= commit_target;
        end
      end
    end
  end

  // generation and validity of profile banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid <= '0;
      generation <= '0;
    end else begin
      if (commit_accept && commit_is_profile) begin
        bank_valid[commit_prof][commit_target] <= 1'b1;
        generation[commit_prof][commit_target] <= generation[commit_prof][commit_target] + 1'b1;
      end
      if (write_accept && write_is_profile) begin
        bank_valid[write_profile][tbl_req.bank] <= 1'b0;
      end
    end
  end

  // generation and validity of the current banks, moved with them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_gen    <= '0;
      prof_valid <= '0;
    end else if (commit_accept && commit_is_profile) begin
      cur_gen[commit_prof]    <= generation[commit_prof][commit_target] + 1'b1;
      prof_valid[commit_prof] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid   <= 1'b0;
      commit_profile <= '0;
      commit_bank    <= 1'b0;
    end else begin
      // a bank committed back unwritten keeps the caches that a running decode may still use
      commit_valid <= commit_accept && commit_is_profile && !bank_valid[commit_prof][commit_target];
      if (commit_accept && commit_is_profile) begin
        commit_profile <= commit_prof;
        commit_bank    <= commit_target;
      end
    end
  end

  // count shown in REFCOUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refcount_value <= '0;
    end else if (refcount_table < TABLE_ID_W'(NUM_PROFILES)) begin
      refcount_value <= prof_refs_next[refcount_table[PROF_W-1:0]][refcount_bank];
    end else if (refcount_table == TABLE_LLR_ID) begin
      refcount_value <= llr_refs_next[refcount_bank];
    end else if (refcount_table == TABLE_RETRY_ID) begin
      refcount_value <= retry_refs_next[refcount_bank];
    end else begin
      refcount_value <= '0;
    end
  end

  // scheduling table, both banks in flops
  assign sched_word0 = kyl_sched_word0_t'(tbl_req.data);
  assign sched_word1 = kyl_sched_word1_t'(tbl_req.data);
  assign unused_fields = ^{sched_word0.reserved, sched_word0.reserved_b, sched_word1.reserved,
                           inc_binding.profile_gen, dec_binding.profile_gen};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        weight_bank[b] <= '0;
        aging_bank[b]  <= AGING_RESET;
        share_bank[b]  <= SHARE_RESET;
        window_bank[b] <= WINDOW_RESET;
        mask_bank[b]   <= '1;
      end
    end else if (write_accept && (write_table == TABLE_SCHED_ID)) begin
      if (tbl_req.index == '0) begin
        weight_bank[tbl_req.bank] <= sched_word0.class_weight;
        aging_bank[tbl_req.bank]  <= sched_word0.aging_shift;
        share_bank[tbl_req.bank]  <= sched_word0.soft_share;
        window_bank[tbl_req.bank] <= sched_word0.credit_window;
      end else begin
        mask_bank[tbl_req.bank] <= sched_word1.class_mask;
      end
    end
  end

  // fields of the current bank, loaded at the commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_weight  <= '0;
      aging_shift   <= AGING_RESET;
      soft_share    <= SHARE_RESET;
      credit_window <= WINDOW_RESET;
      class_mask    <= '1;
    end else if (commit_accept && (commit_req_table == TABLE_SCHED_ID)) begin
      class_weight  <= weight_bank[commit_target];
      aging_shift   <= aging_bank[commit_target];
      soft_share    <= share_bank[commit_target];
      credit_window <= window_bank[commit_target];
      class_mask    <= mask_bank[commit_target];
    end
  end

  // Drain inputs are registered on entry, so the manager judges a core by its state of the
  // cycle before. The enable bits reach the scheduler through a flop as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_enabled   <= '1;
      enabled_before <= '1;
      idle_seen      <= '0;
      dispatch_seen  <= '0;
      load_seen      <= '0;
    end else begin
      core_enabled   <= core_enable;
      enabled_before <= core_enabled;
      idle_seen      <= core_idle;
      dispatch_seen  <= dispatch_pending;
      load_seen      <= load_pending;
    end
  end

  // a draining core is done when idle with nothing dispatched or loading towards it
  assign drain_ready = idle_seen & ~dispatch_seen & ~load_seen;

  // A core found done in the cycle before goes offline only if the scheduler could pick it
  // neither then nor now, so no dispatch can still be on its way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_online   <= '1;
      core_draining <= '0;
      drain_done    <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        drain_done[c] <= 1'b0;
        if (core_enable[c]) begin
          core_online[c]   <= 1'b1;
          core_draining[c] <= 1'b0;
        end else if (core_online[c] && !core_enabled[c] && !enabled_before[c] && drain_ready[c])
        begin
          core_online[c]   <= 1'b0;
          core_draining[c] <= 1'b0;
          drain_done[c]    <= 1'b1;
        end else if (core_online[c]) begin
          core_draining[c] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_TABLES-1:0] cur_bank_prev;
  logic [ NUM_CORES-1:0] finished;
  logic [ NUM_CORES-1:0] pickable;

  assign finished = core_idle & ~dispatch_pending & ~load_pending;
  assign pickable = core_enabled | core_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_bank_prev <= '0;
    end else begin
      cur_bank_prev <= cur_bank;
    end
  end

  // requests
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_req_valid && commit_req_valid))
  else $error("kyl_cfg_mgr: table write and commit in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_req_valid && !commit_req_ack |-> ##[1:SETTLE_W+1] commit_req_ack)
  else $error("kyl_cfg_mgr: commit not answered in time");
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_ack |-> $past(
      tbl_req_valid
  ) && !$past(
      tbl_req_ack
  ))
  else $error("kyl_cfg_mgr: table write answered without a request");
  assert property (@(posedge clk) disable iff (!rst_n) commit_req_ack |-> $past(
      commit_req_valid
  ) && !$past(
      commit_req_ack
  ))
  else $error("kyl_cfg_mgr: commit answered without a request");

  // outputs kept beside the banks match them
  for (genvar p = 0; p < NUM_PROFILES; p++) begin : g_current_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      (cur_gen[p] == generation[p][cur_bank[p]]) && (prof_valid[p] == bank_valid[p][cur_bank[p]]))
    else $error("kyl_cfg_mgr: generation or validity of profile %0d out of step with its bank", p);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
    (class_weight == weight_bank[cur_bank[TABLE_SCHED]]) &&
    (aging_shift == aging_bank[cur_bank[TABLE_SCHED]]) &&
    (soft_share == share_bank[cur_bank[TABLE_SCHED]]) &&
    (credit_window == window_bank[cur_bank[TABLE_SCHED]]) &&
    (class_mask == mask_bank[cur_bank[TABLE_SCHED]]))
  else $error("kyl_cfg_mgr: scheduling fields out of step with the current bank");

  // references name current banks of valid profiles
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_inc_valid |-> (ref_inc_binding.profile_bank == cur_bank[TABLE_ID_W'(ref_inc_profile)]) ||
        (ref_inc_binding.profile_bank == cur_bank_prev[TABLE_ID_W'(ref_inc_profile)]))
  else $error("kyl_cfg_mgr: job bound to a profile bank that was not current");
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_inc_valid |-> (ref_inc_binding.llr_bank == cur_bank[TABLE_LLR]) ||
        (ref_inc_binding.llr_bank == cur_bank_prev[TABLE_LLR]))
  else $error("kyl_cfg_mgr: job bound to an llr bank that was not current");
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_inc_valid |-> (ref_inc_binding.retry_bank == cur_bank[TABLE_RETRY]) ||
        (ref_inc_binding.retry_bank == cur_bank_prev[TABLE_RETRY]))
  else $error("kyl_cfg_mgr: job bound to a retry bank that was not current");
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_inc_valid |-> bank_valid[ref_inc_profile][ref_inc_binding.profile_bank] &&
        (generation[ref_inc_profile][ref_inc_binding.profile_bank] ==
         ref_inc_binding.profile_gen))
  else $error("kyl_cfg_mgr: job bound to an invalid bank or a stale generation");

  // counts never wrap
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid && !(inc_valid && (inc_profile == dec_profile) &&
        (inc_binding.profile_bank == dec_binding.profile_bank)) |->
        prof_refs[dec_profile][dec_binding.profile_bank] != '0)
  else $error("kyl_cfg_mgr: profile reference count underflow");
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid && !(inc_valid && (inc_binding.llr_bank == dec_binding.llr_bank))
        |-> llr_refs[dec_binding.llr_bank] != '0)
  else $error("kyl_cfg_mgr: llr reference count underflow");
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid && !(inc_valid && (inc_binding.retry_bank == dec_binding.retry_bank))
        |-> retry_refs[dec_binding.retry_bank] != '0)
  else $error("kyl_cfg_mgr: retry reference count underflow");
  assert property (@(posedge clk) disable iff (!rst_n)
    inc_valid |-> (prof_refs[inc_profile][inc_binding.profile_bank] != '1) &&
        (llr_refs[inc_binding.llr_bank] != '1) && (retry_refs[inc_binding.retry_bank] != '1))
  else $error("kyl_cfg_mgr: reference count overflow");

  // a bank is written only when shadow and free
  assert property (@(posedge clk) disable iff (!rst_n)
    write_accept |-> (cur_bank[write_table] != tbl_req.bank) && (write_refs == '0))
  else $error("kyl_cfg_mgr: write accepted into a live bank");
  assert property (@(posedge clk) disable iff (!rst_n)
    store_valid |-> (store.table_id != TABLE_SCHED))
  else $error("kyl_cfg_mgr: scheduling word forwarded to the profile store");

  // drains
  assert property (@(posedge clk) disable iff (!rst_n) (core_draining & ~core_online) == '0)
  else $error("kyl_cfg_mgr: offline core still draining");
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ($past(
      core_enable
  ) & ~core_online) == '0)
  else $error("kyl_cfg_mgr: enabled core not brought online");
  assert property (@(posedge clk) disable iff (!rst_n) (drain_done & core_online) == '0)
  else $error("kyl_cfg_mgr: drain done while the core is online");
  assert property (@(posedge clk) disable iff (!rst_n) (drain_done & ~$past(core_online)) == '0)
  else $error("kyl_cfg_mgr: drain done for a core that was already offline");
  assert property (@(posedge clk) disable iff (!rst_n) (drain_done & ~$past(finished, 2)) == '0)
  else $error("kyl_cfg_mgr: core taken offline while it still held work");
  assert property (@(posedge clk) disable iff (!rst_n) (drain_done & $past(pickable)) == '0)
  else $error("kyl_cfg_mgr: core taken offline while the scheduler could pick it");
  assert property (@(posedge clk) disable iff (!rst_n) (drain_done & $past(core_enabled, 2)) == '0)
  else $error("kyl_cfg_mgr: core taken offline after a cycle in which the scheduler could pick it");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tbl_req_valid, commit_req_valid, ref_inc_valid, ref_dec_valid, core_enable}
  ))
  else $error("kyl_cfg_mgr: unknown control input");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {core_idle, dispatch_pending, load_pending}
  ))
  else $error("kyl_cfg_mgr: unknown drain input");

  // caches are dropped only for a bank that no job holds
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid |-> prof_refs_next[commit_profile][commit_bank] == '0)
  else $error("kyl_cfg_mgr: caches of profile %0d bank %0d dropped while jobs hold it",
              commit_profile, commit_bank);
`endif

endmodule
