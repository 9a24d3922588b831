module kyl_top
  import kyl_pkg::*;
#(
    parameter type sub_t = kyl_sub_t,
    parameter type cpl_t = kyl_cpl_t,
    parameter type sreq_t = kyl_sense_req_t,
    parameter type lvl_t = kyl_level_update_t,
    parameter kyl_cfg_t CFG = KYL_CFG_DEFAULT
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           apb_psel,
    input  logic                           apb_penable,
    input  logic                           apb_pwrite,
    input  logic          [APB_ADDR_W-1:0] apb_paddr,
    input  logic          [APB_DATA_W-1:0] apb_pwdata,
    output logic          [APB_DATA_W-1:0] apb_prdata,
    input  logic          [           3:0] apb_pstrb,
    input  logic          [           2:0] apb_pprot,
    output logic                           apb_pready,
    output logic                           apb_pslverr,
    input  logic                           sub_valid,
    output logic                           sub_ready,
    input  sub_t                           sub_data,
    output logic                           cpl_valid,
    input  logic                           cpl_ready,
    output cpl_t                           cpl_data,
    output logic                           sreq_valid,
    input  logic                           sreq_ready,
    output sreq_t                          sreq_data,
    output logic                           lvl_valid,
    input  logic                           lvl_ready,
    output lvl_t                           lvl_data,
    input  logic                           s_axis_tvalid,
    output logic                           s_axis_tready,
    input  beat_t                          s_axis_tdata,
    input  kyl_beat_tag_t                  s_axis_tuser,
    input  logic                           s_axis_tlast,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic          [  AXI_ID_W-1:0] m_axi_awid,
    output logic          [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic          [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic          [           2:0] m_axi_awsize,
    output logic          [           1:0] m_axi_awburst,
    output logic          [           3:0] m_axi_awcache,
    output logic          [           2:0] m_axi_awprot,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    output beat_t                          m_axi_wdata,
    output logic          [BEAT_BYTES-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    input  logic          [  AXI_ID_W-1:0] m_axi_bid,
    input  logic          [           1:0] m_axi_bresp,
    output logic                           irq
);

  localparam int unsigned RING_IDX_W = 17;
  localparam int unsigned RING_ENTRY_W = 16;
  localparam int unsigned SLOT_COUNT_W = SLOT_W + 1;
  localparam int unsigned REF_W = 8;
  localparam int unsigned TABLE_ID_W = 3;
  localparam int unsigned RETRY_IDX_W = 4;
  localparam int unsigned RELEASE_COUNT_W = 2;

  // registers
  logic                                                     ring_en;
  logic             [     AXI_ADDR_W-1:0]                   ring_base;
  logic             [     RING_IDX_W-1:0]                   ring_size;
  logic             [     RING_IDX_W-1:0]                   ring_head;
  logic             [     RING_IDX_W-1:0]                   ring_tail;
  logic                                                     ring_stopped;
  logic                                                     ring_error;
  logic             [   RING_ENTRY_W-1:0]                   ring_error_entry;
  logic             [        EPOCH_W-1:0]                   epoch;
  logic             [   SLOT_COUNT_W-1:0]                   slot_quota;
  logic             [   SLOT_COUNT_W-1:0]                   free_slots;
  logic             [   SLOT_COUNT_W-1:0]                   background_slots;
  stamp_t                                                   now;
  logic                                                     abort_valid;
  job_id_t                                                  abort_job;
  logic                                                     abort_ack;
  logic                                                     abort_refused;
  logic                                                     tbl_req_valid;
  kyl_tbl_write_t                                           tbl_req;
  logic                                                     tbl_req_ack;
  logic                                                     tbl_req_refused;
  logic                                                     commit_req_valid;
  logic             [     TABLE_ID_W-1:0]                   commit_req_table;
  logic                                                     commit_req_ack;
  logic                                                     commit_req_refused;
  logic             [     TABLE_ID_W-1:0]                   refcount_table;
  logic                                                     refcount_bank;
  logic             [          REF_W-1:0]                   refcount_value;
  logic             [      NUM_CORES-1:0]                   core_enable;
  logic             [      NUM_CORES-1:0]                   core_online;
  logic             [      NUM_CORES-1:0]                   core_draining;
  logic             [      NUM_CORES-1:0]                   drain_done;

  // event pulses
  logic                                                     evt_completion;
  logic                                                     job_evt_completion;
  logic                                                     evt_rejected;
  logic                                                     evt_dup;
  job_id_t                                                  dup_job;
  logic                                                     evt_tag_drop;
  logic                                                     evt_read_error;
  logic                                                     evt_miscorrection;
  logic                                                     evt_dma_error;
  logic                                                     evt_uncorrectable;
  logic             [       NUM_HARD-1:0]                   evt_hard_decode;
  logic             [       NUM_HARD-1:0]                   evt_hard_fail;
  logic                                                     evt_sense_req;
  logic                                                     evt_track_sample;
  logic                                                     evt_track_stale;
  logic                                                     evt_shift_change;

  // read-level tracking
  level_t           [     NUM_GROUPS-1:0]                   group_shift;
  kyl_track_cfg_t                                           track_cfg;
  logic                                                     track_sample_valid;
  kyl_track_sample_t                                        track_sample;
  logic                                                     shift_wr_valid;
  group_t                                                   shift_wr_group;
  level_t                                                   shift_wr_shift;
  logic                                                     acc_rd_valid;
  group_t                                                   acc_rd_group;
  logic                                                     acc_rd_done;
  kyl_track_acc_t                                           acc_rd_data;

  // configuration manager and profile store
  logic             [     NUM_TABLES-1:0]                   cur_bank;
  gen_t             [   NUM_PROFILES-1:0]                   cur_gen;
  logic             [   NUM_PROFILES-1:0]                   prof_valid;
  logic                                                     ref_inc_valid;
  prof_idx_t                                                ref_inc_profile;
  kyl_binding_t                                             ref_inc_binding;
  logic                                                     ref_dec_valid;
  prof_idx_t                                                ref_dec_profile;
  kyl_binding_t                                             ref_dec_binding;
  logic                                                     store_valid;
  kyl_tbl_write_t                                           store;
  kyl_prof_hdr_t    [   NUM_PROFILES-1:0][   NUM_BANKS-1:0] prof_hdr;
  kyl_llr_map_t     [      NUM_BANKS-1:0][NUM_LLR_MAPS-1:0] llr_map;
  logic                                                     commit_valid;
  prof_idx_t                                                commit_profile;
  logic                                                     commit_bank;
  logic             [    NUM_CLASSES-1:0][             7:0] class_weight;
  logic             [                3:0]                   aging_shift;
  logic             [                7:0]                   soft_share;
  logic             [                7:0]                   credit_window;
  logic             [      NUM_CORES-1:0][ NUM_CLASSES-1:0] class_mask;
  logic             [      NUM_CORES-1:0]                   core_enabled;
  logic                                                     retry_bank;
  logic             [        RETRY_W-1:0]                   retry_list;
  logic             [    RETRY_IDX_W-1:0]                   retry_index;
  logic             [       OFFSET_W-1:0]                   retry_offset;
  retry_len_t       [      NUM_BANKS-1:0][   NUM_RETRY-1:0] retry_lengths;

  // fill bus, a request line per hard core and per soft context
  localparam int unsigned FILL_LINES = NUM_HARD + NUM_SOFT * kyl_soft_pkg::CONTEXTS;

  logic             [     FILL_LINES-1:0]                   fill_req_valid;
  logic             [     FILL_LINES-1:0]                   fill_req_ready;
  kyl_fill_req_t    [     FILL_LINES-1:0]                   fill_req;
  logic                                                     fill_word_valid;
  kyl_fill_word_t   [      NUM_CORES-1:0]                   fill_word;

  // jobs, elections and dispatch
  logic             [       NUM_JOBS-1:0]                   hard_eligible;
  job_class_e       [       NUM_JOBS-1:0]                   job_class;
  stamp_t           [       NUM_JOBS-1:0]                   job_deadline;
  stamp_t           [       NUM_JOBS-1:0]                   job_since;
  logic                                                     hard_dispatch_valid;
  job_id_t                                                  hard_dispatch_job;
  hcore_id_t                                                hard_dispatch_core;
  logic                                                     launch_valid;
  logic                                                     launch_ready;
  kyl_hard_launch_t                                         launch_data;

  // reads
  logic                                                     read_req_valid;
  logic                                                     read_req_ready;
  kyl_read_req_t                                            read_req;
  logic                                                     read_done_valid;
  logic                                                     read_done_ready;
  kyl_read_done_t                                           read_done;
  logic                                                     slot_release_valid;
  logic             [RELEASE_COUNT_W-1:0]                   slot_release_count;
  slot_t            [                2:0]                   slot_release_slots;
  logic                                                     arm_valid;
  kyl_slot_arm_t                                            arm;
  logic                                                     slot_done_valid;
  kyl_slot_done_t                                           slot_done;

  // sense buffer ports
  logic             [       SB_PORTS-1:0]                   sb_req_valid;
  logic             [       SB_PORTS-1:0]                   sb_req_ready;
  kyl_sb_req_t      [       SB_PORTS-1:0]                   sb_req;
  logic             [       SB_PORTS-1:0]                   sb_rsp_valid;
  beat_t            [       SB_PORTS-1:0]                   sb_rsp_data;

  // hard pool
  logic             [       NUM_HARD-1:0]                   load_valid;
  logic             [       NUM_HARD-1:0]                   load_ready;
  beat_t                                                    load_data;
  logic                                                     load_last;
  kyl_hard_load_t                                           load_desc;
  logic             [       NUM_HARD-1:0]                   core_load_start;
  logic             [       NUM_HARD-1:0]                   load_pending;
  logic             [      NUM_CORES-1:0]                   dispatch_pending;
  logic             [       NUM_HARD-1:0]                   core_free;
  logic             [       NUM_HARD-1:0]                   hard_idle;
  logic             [       NUM_HARD-1:0]                   hard_result_valid;
  logic             [       NUM_HARD-1:0]                   hard_result_ready;
  kyl_dec_result_t  [       NUM_HARD-1:0]                   hard_result;

  // soft pool
  logic             [       NUM_JOBS-1:0]                   soft_eligible;
  logic             [       NUM_JOBS-1:0]                   job_abort_mark;
  logic                                                     soft_dispatch_valid;
  job_id_t                                                  soft_dispatch_job;
  soft_idx_t                                                soft_dispatch_core;
  ctx_idx_t                                                 soft_dispatch_ctx;
  logic                                                     soft_launch_valid;
  logic                                                     soft_launch_ready;
  kyl_soft_launch_t                                         soft_launch;
  logic                                                     llr_return_valid;
  logic                                                     llr_return_ready;
  kyl_soft_return_t                                         llr_return;
  logic                                                     cancel_req_valid;
  soft_idx_t                                                cancel_req_core;
  ctx_idx_t                                                 cancel_req_ctx;
  logic             [       NUM_SOFT-1:0][     NUM_CTX-1:0] llr_pending;
  logic             [       NUM_SOFT-1:0]                   llr_core_pending;
  logic             [       NUM_SOFT-1:0]                   soft_load_valid;
  logic             [       NUM_SOFT-1:0]                   soft_load_ready;
  ctx_idx_t                                                 soft_load_ctx;
  logic             [          COL_W-1:0]                   soft_load_column;
  logic             [          MAX_Z-1:0][       LLR_W-1:0] soft_load_llr;
  logic                                                     soft_load_last;
  kyl_soft_load_t                                           soft_load_desc;
  logic             [       NUM_SOFT-1:0]                   soft_cancel_valid;
  ctx_idx_t                                                 soft_cancel_ctx;
  logic             [       NUM_SOFT-1:0]                   switch_valid;
  ctx_idx_t         [       NUM_SOFT-1:0]                   switch_ctx;
  logic             [       NUM_SOFT-1:0]                   yield_valid;
  ctx_idx_t         [       NUM_SOFT-1:0]                   yield_ctx;
  ctx_state_e       [       NUM_SOFT-1:0][     NUM_CTX-1:0] ctx_state;
  job_id_t          [       NUM_SOFT-1:0][     NUM_CTX-1:0] ctx_job;
  logic             [       NUM_SOFT-1:0][     NUM_CTX-1:0] ctx_host;
  logic             [       NUM_SOFT-1:0]                   iteration_done;
  logic             [       NUM_SOFT-1:0]                   iteration_host;
  logic             [       NUM_SOFT-1:0]                   soft_idle;
  logic             [       NUM_SOFT-1:0]                   soft_result_valid;
  logic             [       NUM_SOFT-1:0]                   soft_result_ready;
  kyl_dec_result_t  [       NUM_SOFT-1:0]                   soft_result;
  logic             [       NUM_SOFT-1:0]                   soft_return_valid;
  logic             [       NUM_SOFT-1:0]                   soft_return_ready;
  kyl_soft_return_t [       NUM_SOFT-1:0]                   soft_return;

  // output path
  logic             [      NUM_CORES-1:0]                   core_out_valid;
  logic             [      NUM_CORES-1:0]                   core_out_ready;
  beat_t            [      NUM_CORES-1:0]                   core_out_data;
  logic             [      NUM_CORES-1:0]                   core_out_last;
  kyl_dec_hdr_t     [      NUM_CORES-1:0]                   core_out_hdr;
  logic                                                     stream_valid;
  logic                                                     stream_ready;
  beat_t                                                    stream_data;
  logic                                                     stream_last;
  kyl_dec_hdr_t                                             stream_hdr;
  logic                                                     wr_valid;
  logic                                                     wr_ready;
  beat_t                                                    wr_data;
  logic             [     BEAT_BYTES-1:0]                   wr_strb;
  logic                                                     wr_last;
  logic             [       BEAT_IDX_W:0]                   wr_beats;
  kyl_dec_hdr_t                                             wr_hdr;
  logic                                                     check_valid;
  logic                                                     check_ready;
  kyl_check_t                                               check_data;
  logic                                                     out_done_valid;
  logic                                                     out_done_ready;
  kyl_out_done_t                                            out_done;
  logic                                                     entry_valid;
  logic                                                     entry_ready;
  cpl_t                                                     entry_data;
  logic                                                     ring_wr_valid;
  logic                                                     ring_wr_ready;
  logic             [     AXI_ADDR_W-1:0]                   ring_wr_addr;
  beat_t                                                    ring_wr_data;
  logic                                                     ring_rsp_valid;
  logic                                                     ring_rsp_error;

  // registers and configuration
  kyl_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .ring_en           (ring_en),
      .ring_base         (ring_base),
      .ring_size         (ring_size),
      .ring_head         (ring_head),
      .ring_tail         (ring_tail),
      .ring_stopped      (ring_stopped),
      .ring_error        (ring_error),
      .ring_error_entry  (ring_error_entry),
      .epoch             (epoch),
      .slot_quota        (slot_quota),
      .free_slots        (free_slots),
      .background_slots  (background_slots),
      .now               (now),
      .abort_valid       (abort_valid),
      .abort_job         (abort_job),
      .abort_ack         (abort_ack),
      .abort_refused     (abort_refused),
      .tbl_req_valid     (tbl_req_valid),
      .tbl_req           (tbl_req),
      .tbl_req_ack       (tbl_req_ack),
      .tbl_req_refused   (tbl_req_refused),
      .commit_req_valid  (commit_req_valid),
      .commit_req_table  (commit_req_table),
      .commit_req_ack    (commit_req_ack),
      .commit_req_refused(commit_req_refused),
      .bank_current      (cur_bank),
      .bank_valid        (prof_valid),
      .refcount_table    (refcount_table),
      .refcount_bank     (refcount_bank),
      .refcount_value    (refcount_value),
      .core_enable       (core_enable),
      .core_online       (core_online),
      .core_draining     (core_draining),
      .drain_done        (drain_done),
      .track_cfg         (track_cfg),
      .group_shift       (group_shift),
      .shift_wr_valid    (shift_wr_valid),
      .shift_wr_group    (shift_wr_group),
      .shift_wr_shift    (shift_wr_shift),
      .acc_rd_valid      (acc_rd_valid),
      .acc_rd_group      (acc_rd_group),
      .acc_rd_done       (acc_rd_done),
      .acc_rd_data       (acc_rd_data),
      .evt_completion    (evt_completion),
      .evt_rejected      (evt_rejected),
      .evt_dup           (evt_dup),
      .dup_job           (dup_job),
      .evt_tag_drop      (evt_tag_drop),
      .evt_read_error    (evt_read_error),
      .evt_miscorrection (evt_miscorrection),
      .evt_dma_error     (evt_dma_error),
      .evt_uncorrectable (evt_uncorrectable),
      .evt_hard_decode   (evt_hard_decode),
      .evt_hard_fail     (evt_hard_fail),
      .evt_sense_req     (evt_sense_req),
      .evt_track_sample  (evt_track_sample),
      .evt_track_stale   (evt_track_stale),
      .evt_shift_change  (evt_shift_change),
      .irq               (irq)
  );

  kyl_cfg_mgr u_cfg_mgr (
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
      .refcount_table    (refcount_table),
      .refcount_bank     (refcount_bank),
      .refcount_value    (refcount_value),
      .cur_bank          (cur_bank),
      .cur_gen           (cur_gen),
      .prof_valid        (prof_valid),
      .ref_inc_valid     (ref_inc_valid),
      .ref_inc_profile   (ref_inc_profile),
      .ref_inc_binding   (ref_inc_binding),
      .ref_dec_valid     (ref_dec_valid),
      .ref_dec_profile   (ref_dec_profile),
      .ref_dec_binding   (ref_dec_binding),
      .store_valid       (store_valid),
      .store             (store),
      .prof_hdr          (prof_hdr),
      .commit_valid      (commit_valid),
      .commit_profile    (commit_profile),
      .commit_bank       (commit_bank),
      .class_weight      (class_weight),
      .aging_shift       (aging_shift),
      .soft_share        (soft_share),
      .credit_window     (credit_window),
      .class_mask        (class_mask),
      .core_enable       (core_enable),
      .core_enabled      (core_enabled),
      .core_idle         ({soft_idle, hard_idle}),
      .dispatch_pending  (dispatch_pending),
      .load_pending      ({llr_core_pending, load_pending}),
      .core_online       (core_online),
      .core_draining     (core_draining),
      .drain_done        (drain_done)
  );

  kyl_profile_store #(
      .SOFT_CONTEXTS(kyl_soft_pkg::CONTEXTS)
  ) u_profile_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .store_valid    (store_valid),
      .store          (store),
      .prof_hdr       (prof_hdr),
      .llr_map        (llr_map),
      .retry_bank     (retry_bank),
      .retry_list     (retry_list),
      .retry_index    (retry_index),
      .retry_offset   (retry_offset),
      .retry_lengths  (retry_lengths),
      .fill_req_valid (fill_req_valid),
      .fill_req_ready (fill_req_ready),
      .fill_req       (fill_req),
      .fill_word_valid(fill_word_valid),
      .fill_word      (fill_word)
  );

  // jobs and scheduling
  kyl_job_table #(
      .sub_t(sub_t),
      .cpl_t(cpl_t)
  ) u_job_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .sub_valid          (sub_valid),
      .sub_ready          (sub_ready),
      .sub_data           (sub_data),
      .cur_profile_bank   (cur_bank[NUM_PROFILES-1:0]),
      .cur_profile_gen    (cur_gen),
      .prof_valid         (prof_valid),
      .cur_llr_bank       (cur_bank[TABLE_LLR]),
      .cur_retry_bank     (cur_bank[TABLE_RETRY]),
      .ref_inc_valid      (ref_inc_valid),
      .ref_inc_profile    (ref_inc_profile),
      .ref_inc_binding    (ref_inc_binding),
      .ref_dec_valid      (ref_dec_valid),
      .ref_dec_profile    (ref_dec_profile),
      .ref_dec_binding    (ref_dec_binding),
      .retry_bank         (retry_bank),
      .retry_list         (retry_list),
      .retry_index        (retry_index),
      .retry_offset       (retry_offset),
      .retry_lengths      (retry_lengths),
      .prof_hdr           (prof_hdr),
      .hard_eligible      (hard_eligible),
      .soft_eligible      (soft_eligible),
      .job_abort_mark     (job_abort_mark),
      .job_class          (job_class),
      .job_deadline       (job_deadline),
      .job_since          (job_since),
      .now                (now),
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
      .slot_release_valid (slot_release_valid),
      .slot_release_count (slot_release_count),
      .slot_release_slots (slot_release_slots),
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
      .cpl_valid          (entry_valid),
      .cpl_ready          (entry_ready),
      .cpl_data           (entry_data),
      .group_shift        (group_shift),
      .sample_valid       (track_sample_valid),
      .sample             (track_sample),
      .abort_valid        (abort_valid),
      .abort_job          (abort_job),
      .abort_ack          (abort_ack),
      .abort_refused      (abort_refused),
      .evt_dup            (evt_dup),
      .dup_job            (dup_job),
      .evt_rejected       (evt_rejected),
      .evt_miscorrection  (evt_miscorrection),
      .evt_uncorrectable  (evt_uncorrectable),
      .evt_hard_decode    (evt_hard_decode),
      .evt_hard_fail      (evt_hard_fail),
      .evt_completion     (job_evt_completion)
  );

  kyl_sched u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .now                (now),
      .hard_eligible      (hard_eligible),
      .job_class          (job_class),
      .job_deadline       (job_deadline),
      .job_since          (job_since),
      .soft_eligible      (soft_eligible),
      .job_abort_mark     (job_abort_mark),
      .class_weight       (class_weight),
      .aging_shift        (aging_shift),
      .class_mask         (class_mask),
      .soft_share         (soft_share),
      .credit_window      (credit_window),
      .core_enabled       (core_enabled),
      .core_draining      (core_draining),
      .core_free          (core_free),
      .core_load_start    (core_load_start),
      .ctx_state          (ctx_state),
      .ctx_job            (ctx_job),
      .ctx_host           (ctx_host),
      .iteration_done     (iteration_done),
      .iteration_host     (iteration_host),
      .llr_pending        (llr_pending),
      .hard_dispatch_valid(hard_dispatch_valid),
      .hard_dispatch_job  (hard_dispatch_job),
      .hard_dispatch_core (hard_dispatch_core),
      .soft_dispatch_valid(soft_dispatch_valid),
      .soft_dispatch_job  (soft_dispatch_job),
      .soft_dispatch_core (soft_dispatch_core),
      .soft_dispatch_ctx  (soft_dispatch_ctx),
      .switch_valid       (switch_valid),
      .switch_ctx         (switch_ctx),
      .yield_valid        (yield_valid),
      .yield_ctx          (yield_ctx),
      .cancel_req_valid   (cancel_req_valid),
      .cancel_req_core    (cancel_req_core),
      .cancel_req_ctx     (cancel_req_ctx),
      .dispatch_pending   (dispatch_pending)
  );

  // read-level tracking
  kyl_track #(
      .lvl_t(lvl_t)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .sample_valid  (track_sample_valid),
      .sample        (track_sample),
      .group_shift   (group_shift),
      .cfg           (track_cfg),
      .shift_wr_valid(shift_wr_valid),
      .shift_wr_group(shift_wr_group),
      .shift_wr_shift(shift_wr_shift),
      .acc_rd_valid  (acc_rd_valid),
      .acc_rd_group  (acc_rd_group),
      .acc_rd_done   (acc_rd_done),
      .acc_rd_data   (acc_rd_data),
      .evt_sample    (evt_track_sample),
      .evt_stale     (evt_track_stale),
      .evt_change    (evt_shift_change),
      .lvl_valid     (lvl_valid),
      .lvl_ready     (lvl_ready),
      .lvl_data      (lvl_data)
  );

  // reads and sense data
  kyl_recovery #(
      .CFG   (CFG),
      .sreq_t(sreq_t)
  ) u_recovery (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_req_valid    (read_req_valid),
      .read_req_ready    (read_req_ready),
      .read_req          (read_req),
      .read_done_valid   (read_done_valid),
      .read_done_ready   (read_done_ready),
      .read_done         (read_done),
      .slot_release_valid(slot_release_valid),
      .slot_release_count(slot_release_count),
      .slot_release_slots(slot_release_slots),
      .abort_mark        (job_abort_mark),
      .arm_valid         (arm_valid),
      .arm               (arm),
      .slot_done_valid   (slot_done_valid),
      .slot_done         (slot_done),
      .sreq_valid        (sreq_valid),
      .sreq_ready        (sreq_ready),
      .sreq_data         (sreq_data),
      .epoch             (epoch),
      .now               (now),
      .slot_quota        (slot_quota),
      .free_count        (free_slots),
      .background_count  (background_slots),
      .evt_sense_req     (evt_sense_req)
  );

  kyl_ingest u_ingest (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .arm_valid     (arm_valid),
      .arm           (arm),
      .done_valid    (slot_done_valid),
      .done          (slot_done),
      .sb_req_valid  (sb_req_valid[SB_PORT_INGEST]),
      .sb_req_ready  (sb_req_ready[SB_PORT_INGEST]),
      .sb_req        (sb_req[SB_PORT_INGEST]),
      .evt_tag_drop  (evt_tag_drop),
      .evt_read_error(evt_read_error)
  );

  kyl_sense_buf #(
      .PORTS(SB_PORTS)
  ) u_sense_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(sb_req_valid),
      .req_ready(sb_req_ready),
      .req      (sb_req),
      .rsp_valid(sb_rsp_valid),
      .rsp_data (sb_rsp_data)
  );

  // soft pool
  kyl_llr_gen u_llr_gen (
      .clk             (clk),
      .rst_n           (rst_n),
      .launch_valid    (soft_launch_valid),
      .launch_ready    (soft_launch_ready),
      .launch          (soft_launch),
      .return_valid    (llr_return_valid),
      .return_ready    (llr_return_ready),
      .return_data     (llr_return),
      .cancel_req_valid(cancel_req_valid),
      .cancel_req_core (cancel_req_core),
      .cancel_req_ctx  (cancel_req_ctx),
      .pending         (llr_pending),
      .prof_hdr        (prof_hdr),
      .llr_map         (llr_map),
      .sb_req_valid    (sb_req_valid[SB_PORT_LLR]),
      .sb_req_ready    (sb_req_ready[SB_PORT_LLR]),
      .sb_req          (sb_req[SB_PORT_LLR]),
      .sb_rsp_valid    (sb_rsp_valid[SB_PORT_LLR]),
      .sb_rsp_data     (sb_rsp_data[SB_PORT_LLR]),
      .load_valid      (soft_load_valid),
      .load_ready      (soft_load_ready),
      .load_ctx        (soft_load_ctx),
      .load_column     (soft_load_column),
      .load_llr        (soft_load_llr),
      .load_last       (soft_load_last),
      .load_desc       (soft_load_desc),
      .cancel_valid    (soft_cancel_valid),
      .cancel_ctx      (soft_cancel_ctx)
  );

  for (genvar i = 0; i < NUM_SOFT; i++) begin : g_soft
    localparam int unsigned CORE = NUM_HARD + i;
    localparam int unsigned LINE = NUM_HARD + i * kyl_soft_pkg::CONTEXTS;

    kyl_soft_core #(
        .CORE_ID(CORE)
    ) u_core (
        .clk            (clk),
        .rst_n          (rst_n),
        .load_valid     (soft_load_valid[i]),
        .load_ready     (soft_load_ready[i]),
        .load_ctx       (soft_load_ctx),
        .load_column    (soft_load_column),
        .load_llr       (soft_load_llr),
        .load_last      (soft_load_last),
        .load_desc      (soft_load_desc),
        .cancel_valid   (soft_cancel_valid[i]),
        .cancel_ctx     (soft_cancel_ctx),
        .fill_req_valid (fill_req_valid[LINE+:kyl_soft_pkg::CONTEXTS]),
        .fill_req_ready (fill_req_ready[LINE+:kyl_soft_pkg::CONTEXTS]),
        .fill_req       (fill_req[LINE+:kyl_soft_pkg::CONTEXTS]),
        .fill_word_valid(fill_word_valid),
        .fill_word      (fill_word[CORE]),
        .commit_valid   (commit_valid),
        .commit_profile (commit_profile),
        .commit_bank    (commit_bank),
        .switch_valid   (switch_valid[i]),
        .switch_ctx     (switch_ctx[i]),
        .yield_valid    (yield_valid[i]),
        .yield_ctx      (yield_ctx[i]),
        .ctx_state      (ctx_state[i]),
        .ctx_job        (ctx_job[i]),
        .ctx_host       (ctx_host[i]),
        .iteration_done (iteration_done[i]),
        .iteration_host (iteration_host[i]),
        .idle           (soft_idle[i]),
        .result_valid   (soft_result_valid[i]),
        .result_ready   (soft_result_ready[i]),
        .result         (soft_result[i]),
        .return_valid   (soft_return_valid[i]),
        .return_ready   (soft_return_ready[i]),
        .return_data    (soft_return[i]),
        .out_valid      (core_out_valid[CORE]),
        .out_ready      (core_out_ready[CORE]),
        .out_data       (core_out_data[CORE]),
        .out_last       (core_out_last[CORE]),
        .out_hdr        (core_out_hdr[CORE])
    );

    assign llr_core_pending[i] = |llr_pending[i];
  end

  // hard pool
  kyl_hard_loader #(
      .CFG(CFG)
  ) u_hard_loader (
      .clk            (clk),
      .rst_n          (rst_n),
      .launch_valid   (launch_valid),
      .launch_ready   (launch_ready),
      .launch_data    (launch_data),
      .prof_hdr       (prof_hdr),
      .sb_req_valid   (sb_req_valid[SB_PORT_HARD_LOAD]),
      .sb_req_ready   (sb_req_ready[SB_PORT_HARD_LOAD]),
      .sb_req         (sb_req[SB_PORT_HARD_LOAD]),
      .sb_rsp_valid   (sb_rsp_valid[SB_PORT_HARD_LOAD]),
      .sb_rsp_data    (sb_rsp_data[SB_PORT_HARD_LOAD]),
      .load_valid     (load_valid),
      .load_ready     (load_ready),
      .load_data      (load_data),
      .load_last      (load_last),
      .load_desc      (load_desc),
      .core_load_start(core_load_start),
      .load_pending   (load_pending)
  );

  for (genvar c = 0; c < NUM_HARD; c++) begin : g_hard
    kyl_hard_core #(
        .CORE_ID(c)
    ) u_core (
        .clk            (clk),
        .rst_n          (rst_n),
        .load_valid     (load_valid[c]),
        .load_ready     (load_ready[c]),
        .load_data      (load_data),
        .load_last      (load_last),
        .load_desc      (load_desc),
        .core_free      (core_free[c]),
        .idle           (hard_idle[c]),
        .fill_req_valid (fill_req_valid[c]),
        .fill_req_ready (fill_req_ready[c]),
        .fill_req       (fill_req[c]),
        .fill_word_valid(fill_word_valid),
        .fill_word      (fill_word[c]),
        .commit_valid   (commit_valid),
        .commit_profile (commit_profile),
        .commit_bank    (commit_bank),
        .result_valid   (hard_result_valid[c]),
        .result_ready   (hard_result_ready[c]),
        .result         (hard_result[c]),
        .out_valid      (core_out_valid[c]),
        .out_ready      (core_out_ready[c]),
        .out_data       (core_out_data[c]),
        .out_last       (core_out_last[c]),
        .out_hdr        (core_out_hdr[c])
    );
  end

  // the queue's own pulse counts completions, and the job table's matches it
  logic unused_job_completion;

  assign unused_job_completion = job_evt_completion;

  // output path
  kyl_out_arb #(
      .SOURCES(NUM_CORES)
  ) u_out_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_out_valid(core_out_valid),
      .core_out_ready(core_out_ready),
      .core_out_data (core_out_data),
      .core_out_last (core_out_last),
      .core_out_hdr  (core_out_hdr),
      .out_valid     (stream_valid),
      .out_ready     (stream_ready),
      .out_data      (stream_data),
      .out_last      (stream_last),
      .out_hdr       (stream_hdr)
  );

  kyl_post_check u_post_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (stream_valid),
      .in_ready    (stream_ready),
      .in_data     (stream_data),
      .in_last     (stream_last),
      .in_hdr      (stream_hdr),
      .prof_hdr    (prof_hdr),
      .sb_req_valid(sb_req_valid[SB_PORT_CHECK]),
      .sb_req_ready(sb_req_ready[SB_PORT_CHECK]),
      .sb_req      (sb_req[SB_PORT_CHECK]),
      .sb_rsp_valid(sb_rsp_valid[SB_PORT_CHECK]),
      .sb_rsp_data (sb_rsp_data[SB_PORT_CHECK]),
      .wr_valid    (wr_valid),
      .wr_ready    (wr_ready),
      .wr_data     (wr_data),
      .wr_strb     (wr_strb),
      .wr_last     (wr_last),
      .wr_beats    (wr_beats),
      .wr_hdr      (wr_hdr),
      .check_valid (check_valid),
      .check_ready (check_ready),
      .check_data  (check_data)
  );

  kyl_dma #(
      .CFG(CFG)
  ) u_dma (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_last       (wr_last),
      .wr_beats      (wr_beats),
      .wr_hdr        (wr_hdr),
      .check_valid   (check_valid),
      .check_ready   (check_ready),
      .check_data    (check_data),
      .ring_wr_valid (ring_wr_valid),
      .ring_wr_ready (ring_wr_ready),
      .ring_wr_addr  (ring_wr_addr),
      .ring_wr_data  (ring_wr_data),
      .ring_rsp_valid(ring_rsp_valid),
      .ring_rsp_error(ring_rsp_error),
      .out_done_valid(out_done_valid),
      .out_done_ready(out_done_ready),
      .out_done      (out_done),
      .evt_dma_error (evt_dma_error),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp)
  );

  kyl_cpl #(
      .CFG  (CFG),
      .cpl_t(cpl_t)
  ) u_cpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .entry_valid     (entry_valid),
      .entry_ready     (entry_ready),
      .entry_data      (entry_data),
      .evt_completion  (evt_completion),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl_data        (cpl_data),
      .ring_en         (ring_en),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_head       (ring_head),
      .ring_tail       (ring_tail),
      .ring_stopped    (ring_stopped),
      .ring_error      (ring_error),
      .ring_error_entry(ring_error_entry),
      .ring_wr_valid   (ring_wr_valid),
      .ring_wr_ready   (ring_wr_ready),
      .ring_wr_addr    (ring_wr_addr),
      .ring_wr_data    (ring_wr_data),
      .ring_rsp_valid  (ring_rsp_valid),
      .ring_rsp_error  (ring_rsp_error)
  );

`ifndef SYNTHESIS
  // Assertions of the block start at the first clock edge in reset after rst_n has fallen. Before
  // that the flops hold their start state, and a random start can also give a clock edge at time
  // 0 with rst_n high.
  logic reset_fell;

  initial begin
    reset_fell = 1'b0;
    $assertoff;
  end

  always @(negedge rst_n) begin
    reset_fell <= 1'b1;
  end

  always @(posedge clk) begin
    if (reset_fell && !rst_n) begin
      $asserton;
    end
  end

  // block ports in reset
  assert property (@(posedge clk)
    !rst_n |-> !sub_ready && !cpl_valid && !sreq_valid && !s_axis_tready)
  else $error("kyl_top: port ready or valid in reset");
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("kyl_top: axi valid or ready in reset");
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("kyl_top: apb ready in reset");
  assert property (@(posedge clk) !rst_n |-> !lvl_valid)
  else $error("kyl_top: level update offered in reset");

  // a level update is held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    lvl_valid && !lvl_ready |=> lvl_valid && $stable(
      lvl_data
  ))
  else $error("kyl_top: level update changed before it was taken");

  // Outstanding runs from the arm of a slot, where its sense request enters the request queue, to
  // the end of its packet. The arm comes before the request is accepted at the port.
  logic [NUM_SLOTS-1:0] packet_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_outstanding <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (arm_valid && arm.slot == slot_t'(s)) packet_outstanding[s] <= 1'b1;
        else if (slot_done_valid && slot_done.slot == slot_t'(s)) packet_outstanding[s] <= 1'b0;
      end
    end
  end

  // A slot is free only while no packet into it is outstanding. The job table names a slot whose
  // packet is outstanding only with the record of a job whose read failed, and the allocator
  // frees that slot once the packet ends.
  logic record_release;
  logic record_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_release <= 1'b0;
      record_failed  <= 1'b0;
    end else begin
      record_release <= entry_valid && entry_ready;
      record_failed  <= entry_data.status == STATUS_READ_ERROR;
    end
  end

  a_no_release_while_packet_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    (u_recovery.u_alloc.slot_free & packet_outstanding) == '0)
  else $error("kyl_top: slot free while a packet into it is outstanding");

  for (genvar k = 0; k < 3; k++) begin : g_release_checks
    a_outstanding_release_after_read_error :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_release_valid && slot_release_count > RELEASE_COUNT_W'(k) &&
      packet_outstanding[slot_release_slots[k]] &&
      !(slot_done_valid && slot_done.slot == slot_release_slots[k]) |->
      record_release && record_failed)
    else
      $error(
          "kyl_top: slot %0d named while a packet into it is outstanding, not with a read error",
          slot_release_slots[k]
      );
  end

  // Bank references against the jobs that hold them. A job is bound to the banks current at its
  // submission and holds them from its admission in stage 1 until its record leaves for the
  // completion queue. Stage 1 takes submissions in order, so a list of the submitted ids tells
  // which job an admission or a rejection belongs to.
  logic                        submit_taken;
  logic                        admission_end;
  job_id_t                     admission_order [NUM_JOBS];
  job_id_t                     admission_head;
  job_id_t                     admission_tail;
  job_id_t                     admitted;
  int                          admissions_waiting;
  prof_idx_t    [NUM_JOBS-1:0] submitted_profile;
  kyl_binding_t [NUM_JOBS-1:0] submitted_binding;
  logic         [NUM_JOBS-1:0] bound;
  prof_idx_t    [NUM_JOBS-1:0] bound_profile;
  kyl_binding_t [NUM_JOBS-1:0] bound_binding;
  int                          profile_jobs    [NUM_PROFILES][NUM_BANKS];
  int                          llr_jobs        [NUM_BANKS];
  int                          retry_jobs      [NUM_BANKS];
  int                          profile_counted [NUM_PROFILES][NUM_BANKS];
  int                          llr_counted     [NUM_BANKS];
  int                          retry_counted   [NUM_BANKS];

  assign submit_taken = sub_valid && sub_ready && !u_job_table.job_live[sub_data.job];
  assign admission_end = ref_inc_valid || evt_rejected;
  assign admitted = admission_order[admission_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admission_head     <= '0;
      admission_tail     <= '0;
      admissions_waiting <= 0;
      bound              <= '0;
    end else begin
      if (submit_taken) begin
        admission_order[admission_tail] <= sub_data.job;
        admission_tail <= admission_tail + 1'b1;
        submitted_profile[sub_data.job] <= sub_data.profile;
        submitted_binding[sub_data.job] <= '{
            profile_bank: cur_bank[TABLE_ID_W'(sub_data.profile)],
            profile_gen: cur_gen[sub_data.profile],
            llr_bank: cur_bank[TABLE_LLR],
            retry_bank: cur_bank[TABLE_RETRY]
        };
      end
      if (admission_end) begin
        admission_head <= admission_head + 1'b1;
      end
      admissions_waiting <= admissions_waiting + int'(submit_taken) - int'(admission_end);
      if (entry_valid && entry_ready) begin
        bound[entry_data.job] <= 1'b0;
      end
      if (ref_inc_valid) begin
        bound[admitted]         <= 1'b1;
        bound_profile[admitted] <= submitted_profile[admitted];
        bound_binding[admitted] <= submitted_binding[admitted];
      end
    end
  end

  always_comb begin
    profile_jobs = '{default: '{default: 0}};
    llr_jobs     = '{default: 0};
    retry_jobs   = '{default: 0};
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (bound[job]) begin
        profile_jobs[bound_profile[job]][bound_binding[job].profile_bank] += 1;
        llr_jobs[bound_binding[job].llr_bank] += 1;
        retry_jobs[bound_binding[job].retry_bank] += 1;
      end
    end
  end

  // the manager registers every update on entry, so its counts follow the jobs a cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_counted <= '{default: '{default: 0}};
      llr_counted     <= '{default: 0};
      retry_counted   <= '{default: 0};
    end else begin
      profile_counted <= profile_jobs;
      llr_counted     <= llr_jobs;
      retry_counted   <= retry_jobs;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) admission_end |-> admissions_waiting > 0)
  else $error("kyl_top: admission in stage 1 without a submission");
  assert property (@(posedge clk) disable iff (!rst_n) (bound & ~u_job_table.job_live) == '0)
  else $error("kyl_top: job bound to banks after it was freed");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_reference_checks
    for (genvar p = 0; p < NUM_PROFILES; p++) begin : g_profiles
      a_profile_references :
      assert property (@(posedge clk) disable iff (!rst_n)
        int'(u_cfg_mgr.prof_refs[p][b]) == profile_counted[p][b])
      else
        $error("kyl_top: profile %0d bank %0d counts %0d references for %0d bound jobs", p, b,
               $sampled(u_cfg_mgr.prof_refs[p][b]), $sampled(profile_counted[p][b]));
    end
    a_llr_references :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(u_cfg_mgr.llr_refs[b]) == llr_counted[b])
    else
      $error("kyl_top: llr bank %0d counts %0d references for %0d bound jobs", b,
             $sampled(u_cfg_mgr.llr_refs[b]), $sampled(llr_counted[b]));
    a_retry_references :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(u_cfg_mgr.retry_refs[b]) == retry_counted[b])
    else
      $error("kyl_top: retry bank %0d counts %0d references for %0d bound jobs", b,
             $sampled(u_cfg_mgr.retry_refs[b]), $sampled(retry_counted[b]));
  end

  // A submission binds its group's shift of the submission cycle, or 0 without tracking, and
  // every sense request of the job carries it.
  level_t [NUM_JOBS-1:0] submitted_shift;

  always_ff @(posedge clk) begin
    if (submit_taken) begin
      submitted_shift[sub_data.job] <= sub_data.track_en ? group_shift[sub_data.track_group] : '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    sreq_valid |-> sreq_data.level_shift == submitted_shift[sreq_data.job])
  else
    $error(
        "kyl_top: sense request of job %0d at shift %0d, bound %0d",
        sreq_data.job,
        sreq_data.level_shift,
        submitted_shift[sreq_data.job]
    );
`endif

endmodule
