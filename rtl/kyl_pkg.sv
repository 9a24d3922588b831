package kyl_pkg;

  // sizes of the product
  localparam int unsigned NUM_JOBS      = 128;
  localparam int unsigned NUM_HARD      = 6;
  localparam int unsigned NUM_SOFT      = 2;
  localparam int unsigned NUM_CORES     = NUM_HARD + NUM_SOFT;
  localparam int unsigned NUM_SLOTS     = 64;
  localparam int unsigned NUM_PROFILES  = 4;
  localparam int unsigned NUM_BANKS     = 2;
  localparam int unsigned NUM_LLR_MAPS  = 8;
  localparam int unsigned NUM_RETRY     = 8;
  localparam int unsigned MAX_REREADS   = 15;
  localparam int unsigned NUM_CLASSES   = 4;
  localparam int unsigned NUM_CTX       = 2;
  localparam int unsigned NUM_GROUPS    = 256;

  // code limits
  localparam int unsigned MAX_Z         = 256;
  localparam int unsigned MAX_MB        = 20;
  localparam int unsigned MAX_NB        = 160;
  localparam int unsigned MAX_N         = 38912;
  localparam int unsigned MAX_CIRC      = 1024;
  localparam int unsigned MAX_HARD_WORDS = 512;
  localparam int unsigned MAX_SWEEPS    = 16;
  localparam int unsigned NUM_THRESH    = 8;
  localparam int unsigned MAX_ITER      = 30;

  // hard core flip visibility delay, in hard-list words
  localparam int unsigned HARD_D        = 6;

  // data paths
  localparam int unsigned BEAT_W        = 512;
  localparam int unsigned BEAT_BYTES    = BEAT_W / 8;
  localparam int unsigned SLOT_BEATS    = MAX_N / BEAT_W;
  localparam int unsigned SB_BANKS      = 8;
  localparam int unsigned AXI_ADDR_W    = 64;
  localparam int unsigned AXI_ID_W      = 4;
  localparam int unsigned AXI_LEN_W     = 8;
  localparam int unsigned APB_ADDR_W    = 12;
  localparam int unsigned APB_DATA_W    = 32;
  localparam int unsigned PS_WORD_W     = 72;
  localparam int unsigned PS_WORDS_PER_REGION = 1024;
  localparam int unsigned CPL_RECORD_BYTES = 64;

  // field widths
  localparam int unsigned JOB_W         = $clog2(NUM_JOBS);
  localparam int unsigned HCORE_W       = $clog2(NUM_HARD);
  localparam int unsigned CORE_W        = $clog2(NUM_CORES);
  localparam int unsigned SOFT_W        = $clog2(NUM_SOFT);
  localparam int unsigned CTX_IDX_W     = $clog2(NUM_CTX);
  localparam int unsigned SLOT_W        = $clog2(NUM_SLOTS);
  localparam int unsigned BEAT_IDX_W    = $clog2(SLOT_BEATS);
  localparam int unsigned PROF_W        = $clog2(NUM_PROFILES);
  localparam int unsigned LLR_MAP_W     = $clog2(NUM_LLR_MAPS);
  localparam int unsigned RETRY_W       = $clog2(NUM_RETRY);
  localparam int unsigned SEQ_W         = 4;
  localparam int unsigned EPOCH_W       = 8;
  localparam int unsigned GEN_W         = 8;
  localparam int unsigned TAG_W         = 16;
  localparam int unsigned TIME_W        = 32;
  localparam int unsigned DIE_W         = 8;
  localparam int unsigned PAGE_W        = 24;
  localparam int unsigned OFFSET_W      = 8;
  localparam int unsigned STEP_W        = 5;
  localparam int unsigned ITER_W        = 5;
  localparam int unsigned SYN_W         = 13;
  localparam int unsigned CORR_W        = 16;
  localparam int unsigned COL_W         = 8;
  localparam int unsigned ROW_W         = 5;
  localparam int unsigned SHIFT_W       = 8;
  localparam int unsigned THRESH_W      = 4;
  localparam int unsigned LLR_W         = 5;
  localparam int unsigned GROUP_W       = $clog2(NUM_GROUPS);
  localparam int unsigned LEVEL_W       = 8;
  localparam int unsigned TRACK_ACC_W   = 16;
  localparam int unsigned TRACK_COUNT_W = 8;
  localparam int unsigned PS_ADDR_W     = $clog2(NUM_PROFILES * NUM_BANKS * PS_WORDS_PER_REGION);
  localparam int unsigned PS_INDEX_W    = $clog2(PS_WORDS_PER_REGION);

  // ladder steps: 0 first read, 1..15 re-reads, 16 soft attempt
  localparam logic [STEP_W-1:0] STEP_FIRST = 5'd0;
  localparam logic [STEP_W-1:0] STEP_SOFT  = 5'd16;

  // profile store regions
  localparam int unsigned PS_HDR_BASE   = 0;
  localparam int unsigned PS_SOFT_BASE  = 64;
  localparam int unsigned PS_HARD_BASE  = 512;

  typedef logic [JOB_W-1:0]     job_id_t;
  typedef logic [HCORE_W-1:0]   hcore_id_t;
  typedef logic [CORE_W-1:0]    core_id_t;
  typedef logic [SOFT_W-1:0]    soft_idx_t;
  typedef logic [CTX_IDX_W-1:0] ctx_idx_t;
  typedef logic [SLOT_W-1:0]    slot_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;
  typedef logic [PROF_W-1:0]    prof_idx_t;
  typedef logic [GEN_W-1:0]     gen_t;
  typedef logic [TIME_W-1:0]    stamp_t;
  typedef logic [STEP_W-1:0]    step_t;
  typedef logic [BEAT_W-1:0]    beat_t;
  typedef logic [PS_WORD_W-1:0] ps_word_t;
  typedef logic [GROUP_W-1:0]   group_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic [$clog2(MAX_REREADS + 1)-1:0] retry_len_t;

  typedef enum logic [1:0] {
    CLASS_HOST     = 2'd0,
    CLASS_RETRY    = 2'd1,
    CLASS_RELOCATE = 2'd2,
    CLASS_SCAN     = 2'd3
  } job_class_e;

  typedef enum logic [1:0] {
    Z_64  = 2'd0,
    Z_128 = 2'd1,
    Z_256 = 2'd2
  } z_sel_e;

  typedef enum logic [3:0] {
    STATUS_OK            = 4'd0,
    STATUS_UNCORRECTABLE = 4'd1,
    STATUS_REJECTED      = 4'd2,
    STATUS_READ_ERROR    = 4'd3,
    STATUS_DMA_ERROR     = 4'd4,
    STATUS_ABORTED       = 4'd5
  } cpl_status_e;

  typedef enum logic [1:0] {
    DECODER_NONE = 2'd0,
    DECODER_HARD = 2'd1,
    DECODER_SOFT = 2'd2
  } decoder_e;

  typedef enum logic [2:0] {
    TABLE_PROFILE0 = 3'd0,
    TABLE_PROFILE1 = 3'd1,
    TABLE_PROFILE2 = 3'd2,
    TABLE_PROFILE3 = 3'd3,
    TABLE_LLR      = 3'd4,
    TABLE_RETRY    = 3'd5,
    TABLE_SCHED    = 3'd6
  } table_e;

  localparam int unsigned NUM_TABLES = 7;

  // one configuration struct for the block
  typedef struct packed {
    logic [7:0]  num_hard_cores;
    logic [7:0]  num_soft_cores;
    logic [15:0] ingest_fifo_depth;
    logic [15:0] cpl_fifo_depth;
    logic [15:0] dma_outstanding;
    logic [15:0] sense_req_fifo_depth;
    logic [15:0] launch_fifo_depth;
  } kyl_cfg_t;

  localparam kyl_cfg_t KYL_CFG_DEFAULT = '{
    num_hard_cores:       8'(NUM_HARD),
    num_soft_cores:       8'(NUM_SOFT),
    ingest_fifo_depth:    16'd4,
    cpl_fifo_depth:       16'd16,
    dma_outstanding:      16'd8,
    sense_req_fifo_depth: 16'd8,
    launch_fifo_depth:    16'd4
  };

  // submission port
  typedef struct packed {
    job_id_t                 job;
    job_class_e              job_class;
    logic [TAG_W-1:0]        tag;
    prof_idx_t               profile;
    logic [LLR_MAP_W-1:0]    llr_map;
    logic [RETRY_W-1:0]      retry_list;
    logic [TIME_W-1:0]       deadline;
    logic [AXI_ADDR_W-1:0]   buf_addr;
    logic [DIE_W-1:0]        die;
    logic [PAGE_W-1:0]       page;
    group_t                  track_group;
    logic                    track_en;
    level_t                  read_shift;
    step_t                   start_step;
    logic [ITER_W-1:0]       iter_budget;
  } kyl_sub_t;

  // completion port and ring record body
  typedef struct packed {
    job_id_t                 job;
    logic [TAG_W-1:0]        tag;
    cpl_status_e             status;
    job_class_e              job_class;
    decoder_e                decoder;
    step_t                   final_step;
    logic [ITER_W-1:0]       iterations;
    logic [SYN_W-1:0]        syndrome_weight;
    logic [CORR_W-1:0]       corr_0to1;
    logic [CORR_W-1:0]       corr_1to0;
    logic [3:0]              miscorrections;
    logic [TIME_W-1:0]       wait_cycles;
    logic [TIME_W-1:0]       exec_cycles;
  } kyl_cpl_t;

  // sense request port
  typedef struct packed {
    job_id_t                 job;
    logic [DIE_W-1:0]        die;
    logic [PAGE_W-1:0]       page;
    logic [OFFSET_W-1:0]     offset_idx;
    level_t                  level_shift;
    logic [1:0]              sense_idx;
    logic                    transfer_only;
    logic [BEAT_IDX_W:0]     beats;
    slot_t                   slot;
    logic [SEQ_W-1:0]        seq;
    logic [EPOCH_W-1:0]      epoch;
  } kyl_sense_req_t;

  // level-update port
  typedef struct packed {
    group_t                  group;
    level_t                  shift;
  } kyl_level_update_t;

  // ingest beat tag, carried on tuser
  typedef struct packed {
    logic                    read_fail;
    logic [EPOCH_W-1:0]      epoch;
    logic [SEQ_W-1:0]        seq;
    logic [1:0]              sense_idx;
    slot_t                   slot;
  } kyl_beat_tag_t;

  // profile header, two store words
  typedef struct packed {
    logic [6:0]              reserved;
    logic [7:0]              meta_bytes;
    logic [12:0]             user_bytes;
    logic [9:0]              hard_words;
    logic [10:0]             soft_count;
    logic [7:0]              kb;
    logic [7:0]              nb;
    logic [4:0]              mb;
    z_sel_e                  z_sel;
  } kyl_prof_hdr0_t;

  typedef struct packed {
    logic [28:0]                          reserved;
    logic [NUM_THRESH-1:0][THRESH_W-1:0]  thresholds;
    logic [4:0]                           sweep_limit;
    logic [2:0]                           bf_weight;
    logic [2:0]                           ms_offset;
  } kyl_prof_hdr1_t;

  typedef struct packed {
    kyl_prof_hdr1_t hdr1;
    kyl_prof_hdr0_t hdr0;
  } kyl_prof_hdr_t;

  // soft list entry, four to a store word
  typedef struct packed {
    logic                    last_in_layer;
    logic [SHIFT_W-1:0]      shift;
    logic [COL_W-1:0]        column;
  } kyl_soft_entry_t;

  typedef struct packed {
    logic [3:0]              reserved;
    kyl_soft_entry_t [3:0]   entry;
  } kyl_soft_word_t;

  // hard list word, one block column of up to four circulants
  typedef struct packed {
    logic                    valid;
    logic [ROW_W-1:0]        row;
    logic [SHIFT_W-1:0]      shift;
  } kyl_hard_circ_t;

  typedef struct packed {
    logic [6:0]              reserved;
    logic                    last_of_column;
    logic [COL_W-1:0]        column;
    kyl_hard_circ_t [3:0]    circ;
  } kyl_hard_word_t;

  // llr map, one store word per map
  typedef struct packed {
    logic [21:0]                 reserved;
    logic [7:0][LLR_W-1:0]       three_sense;
    logic [1:0][LLR_W-1:0]       one_sense;
  } kyl_llr_map_t;

  // scheduling table, store words 0 and 1
  typedef struct packed {
    logic [15:0]             reserved;
    logic [3:0]              aging_shift;
    logic [3:0]              reserved_b;
    logic [7:0]              credit_window;
    logic [7:0]              soft_share;
    logic [3:0][7:0]         class_weight;
  } kyl_sched_word0_t;

  typedef struct packed {
    logic [39:0]                       reserved;
    logic [NUM_CORES-1:0][3:0]         class_mask;
  } kyl_sched_word1_t;

  // --------------------------------------------------------------------
  // internal transfers between units

  // job table to hard loader
  typedef struct packed {
    job_id_t                 job;
    hcore_id_t               core;
    slot_t                   slot;
    prof_idx_t               profile;
    logic                    bank;
    gen_t                    gen;
    step_t                   step;
    logic [AXI_ADDR_W-1:0]   buf_addr;
  } kyl_hard_launch_t;

  // hard loader to hard core, held for a whole load
  typedef struct packed {
    job_id_t                 job;
    slot_t                   slot;
    prof_idx_t               profile;
    logic                    bank;
    gen_t                    gen;
    step_t                   step;
    logic [AXI_ADDR_W-1:0]   buf_addr;
  } kyl_hard_load_t;

  // llr generator to soft core, held for a whole load
  typedef struct packed {
    job_id_t                 job;
    slot_t                   slot;
    prof_idx_t               profile;
    logic                    bank;
    gen_t                    gen;
    step_t                   step;
    logic                    host;
    logic [ITER_W-1:0]       iter_budget;
    logic [AXI_ADDR_W-1:0]   buf_addr;
  } kyl_soft_load_t;

  // job table to llr generator, one soft load; slots[0] holds sense 0
  typedef struct packed {
    job_id_t                 job;
    soft_idx_t               core;
    ctx_idx_t                ctx;
    logic                    host;
    logic                    three_sense;
    slot_t [2:0]             slots;
    prof_idx_t               profile;
    logic                    bank;
    gen_t                    gen;
    logic                    llr_bank;
    logic [LLR_MAP_W-1:0]    llr_map;
    step_t                   step;
    logic [ITER_W-1:0]       iter_budget;
    logic [AXI_ADDR_W-1:0]   buf_addr;
  } kyl_soft_launch_t;

  // a job handed back to the table by a soft core or the llr generator
  typedef struct packed {
    job_id_t                 job;
    stamp_t                  suspended;
  } kyl_soft_return_t;

  typedef enum logic [2:0] {
    CTX_FREE      = 3'd0,
    CTX_LOADING   = 3'd1,
    CTX_LOADED    = 3'd2,
    CTX_RUNNING   = 3'd3,
    CTX_SUSPENDED = 3'd4,
    CTX_UNLOADING = 3'd5
  } ctx_state_e;

  // decode result of a core
  typedef struct packed {
    job_id_t                 job;
    core_id_t                core;
    logic                    success;
    logic [ITER_W-1:0]       iterations;
    logic [SYN_W-1:0]        syndrome_weight;
    stamp_t                  suspended;
  } kyl_dec_result_t;

  // sideband of every decoded-data beat
  typedef struct packed {
    job_id_t                 job;
    core_id_t                core;
    slot_t                   slot;
    prof_idx_t               profile;
    logic                    bank;
    step_t                   step;
    decoder_e                decoder;
    logic [ITER_W-1:0]       iterations;
    stamp_t                  suspended;
    logic [AXI_ADDR_W-1:0]   buf_addr;
  } kyl_dec_hdr_t;

  // post-decode check to dma, with the last data beat
  typedef struct packed {
    logic                    crc_ok;
    logic [CORR_W-1:0]       corr_0to1;
    logic [CORR_W-1:0]       corr_1to0;
  } kyl_check_t;

  // dma to job table once every data write of a step has its response
  typedef struct packed {
    job_id_t                 job;
    logic                    crc_ok;
    logic                    dma_error;
    decoder_e                decoder;
    logic [ITER_W-1:0]       iterations;
    logic [CORR_W-1:0]       corr_0to1;
    logic [CORR_W-1:0]       corr_1to0;
    stamp_t                  suspended;
  } kyl_out_done_t;

  // job table to recovery: a read for the job's next step
  typedef struct packed {
    job_id_t                 job;
    job_class_e              job_class;
    logic [DIE_W-1:0]        die;
    logic [PAGE_W-1:0]       page;
    logic [OFFSET_W-1:0]     offset_idx;
    level_t                  level_shift;
    logic                    transfer_only;
    logic                    three_sense;
    logic                    holds_slot;
    slot_t                   slot;
    logic [BEAT_IDX_W:0]     beats;
  } kyl_read_req_t;

  // recovery to job table: the read of a step is in, or failed
  typedef struct packed {
    job_id_t                 job;
    logic                    read_error;
    slot_t [2:0]             slots;
    logic [1:0]              slot_count;
    stamp_t                  ready_at;
  } kyl_read_done_t;

  // recovery to ingest: a slot armed for one packet
  typedef struct packed {
    slot_t                   slot;
    logic [SEQ_W-1:0]        seq;
    logic [EPOCH_W-1:0]      epoch;
    logic [1:0]              sense_idx;
    logic [BEAT_IDX_W:0]     beats;
  } kyl_slot_arm_t;

  // ingest to recovery: the armed packet of a slot ended
  typedef struct packed {
    slot_t                   slot;
    logic                    read_error;
  } kyl_slot_done_t;

  // sense buffer requester ports
  localparam int unsigned SB_PORTS          = 4;
  localparam int unsigned SB_PORT_INGEST    = 0;
  localparam int unsigned SB_PORT_HARD_LOAD = 1;
  localparam int unsigned SB_PORT_LLR       = 2;
  localparam int unsigned SB_PORT_CHECK     = 3;

  // sense buffer request
  typedef struct packed {
    logic                    write;
    slot_t                   slot;
    beat_idx_t               word;
    beat_t                   wdata;
  } kyl_sb_req_t;

  // fill bus request from a core's schedule cache
  typedef struct packed {
    prof_idx_t               profile;
    logic                    bank;
    logic                    soft_list;
    logic                    host;
  } kyl_fill_req_t;

  // fill bus word, broadcast to every core
  typedef struct packed {
    core_id_t                dest;
    logic [PS_INDEX_W-1:0]   index;
    logic                    last;
    ps_word_t                data;
  } kyl_fill_word_t;

  // table window write from the register file
  typedef struct packed {
    table_e                  table_id;
    logic                    bank;
    logic [PS_INDEX_W-1:0]   index;
    ps_word_t                data;
  } kyl_tbl_write_t;

  // job table to tracking engine, with a record that enters the completion queue
  typedef struct packed {
    group_t                  group;
    level_t                  read_shift;
    logic [CORR_W-1:0]       corr_0to1;
    logic [CORR_W-1:0]       corr_1to0;
  } kyl_track_sample_t;

  // tracking registers
  typedef struct packed {
    logic                    enable;
    logic                    polarity;
    logic [TRACK_COUNT_W-1:0] window;
    logic [4:0]              fraction;
    logic [TRACK_ACC_W-1:0]  floor_bits;
    logic [3:0]              step;
    level_t                  lower;
    level_t                  upper;
  } kyl_track_cfg_t;

  // accumulators of one group, one RAM word
  typedef struct packed {
    logic [TRACK_ACC_W-1:0]   acc_0to1;
    logic [TRACK_ACC_W-1:0]   acc_1to0;
    logic [TRACK_COUNT_W-1:0] count;
  } kyl_track_acc_t;

  // bank binding of a job
  typedef struct packed {
    logic                    profile_bank;
    gen_t                    profile_gen;
    logic                    llr_bank;
    logic                    retry_bank;
  } kyl_binding_t;

  // words of a codeword in a slot, ceil(nb * Z / 512)
  // verilator lint_off UNUSEDSIGNAL
  // only z_sel and nb of the header are needed
  function automatic logic [BEAT_IDX_W:0] beats_of(kyl_prof_hdr0_t hdr);
    logic [COL_W:0] columns;
    columns = {1'b0, hdr.nb};
    case (hdr.z_sel)
      Z_64:    return (BEAT_IDX_W + 1)'((columns + 9'd7) >> 3);
      Z_128:   return (BEAT_IDX_W + 1)'((columns + 9'd3) >> 2);
      default: return (BEAT_IDX_W + 1)'((columns + 9'd1) >> 1);
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
