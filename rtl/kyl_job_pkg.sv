package kyl_job_pkg;

  import kyl_pkg::*;

  localparam int unsigned RETRY_INDEX_W = 4;
  localparam int unsigned RETRY_LEN_W = 4;
  localparam int unsigned LINE_SHIFT = 6;
  localparam int unsigned BUF_LINE_W = AXI_ADDR_W - LINE_SHIFT;
  localparam int unsigned MISCORR_W = 4;
  localparam int unsigned SLOT_COUNT_W = 2;
  localparam int unsigned HALF_W = TIME_W / 2;

  typedef enum logic [3:0] {
    JOB_FREE       = 4'd0,
    JOB_QUEUED     = 4'd1,
    JOB_READING    = 4'd2,
    JOB_READY      = 4'd3,
    JOB_CORE       = 4'd4,
    JOB_ABORTING   = 4'd5,
    JOB_DONE       = 4'd6,
    JOB_SOFT_READY = 4'd7,
    JOB_SOFT       = 4'd8
  } job_state_e;

  typedef enum logic [3:0] {
    EVENT_SUBMIT        = 4'd0,
    EVENT_DISPATCH      = 4'd1,
    EVENT_ABORT         = 4'd2,
    EVENT_READ          = 4'd3,
    EVENT_READ_DONE     = 4'd4,
    EVENT_OUT_DONE      = 4'd5,
    EVENT_HARD_RESULT   = 4'd6,
    EVENT_SOFT_DISPATCH = 4'd7,
    EVENT_SOFT_RESULT   = 4'd8,
    EVENT_SOFT_RETURN   = 4'd9
  } event_kind_e;

  // payload ram entry
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    job_class_e              job_class;
    prof_idx_t               profile;
    logic [LLR_MAP_W-1:0]    llr_map;
    logic [RETRY_W-1:0]      retry_list;
    logic [BUF_LINE_W-1:0]   buf_line;
    logic [DIE_W-1:0]        die;
    logic [PAGE_W-1:0]       page;
    group_t                  track_group;
    logic                    track_en;
    level_t                  read_shift;
    level_t                  level_shift;
    logic [ITER_W-1:0]       iter_budget;
    kyl_binding_t            binding;
    logic                    rejected;
    logic [RETRY_LEN_W-1:0]  retry_length;
    step_t                   step;
    logic [SLOT_COUNT_W-1:0] slot_count;
    slot_t [2:0]             slots;
    decoder_e                decoder;
    logic [ITER_W-1:0]       iterations;
    logic [SYN_W-1:0]        syndrome_weight;
    logic [CORR_W-1:0]       corr_0to1;
    logic [CORR_W-1:0]       corr_1to0;
    logic [MISCORR_W-1:0]    miscorrections;
    stamp_t                  stamp;
  } job_entry_t;

  // retry lookup of the read of a step
  typedef struct packed {
    logic                     bank;
    logic [RETRY_W-1:0]       list;
    logic [RETRY_INDEX_W-1:0] index;
  } retry_lookup_t;

  // a job due to read, with the lookup of its offset
  typedef struct packed {
    job_id_t       job;
    retry_lookup_t lookup;
  } read_entry_t;

  // time totals ram entry, each total saturated at 2^32 - 1
  typedef struct packed {
    stamp_t wait_cycles;
    stamp_t exec_cycles;
  } job_totals_t;

  // low halves of the event's time differences, the high halves follow in stage 2
  typedef struct packed {
    logic              wait_elapsed;
    logic              wait_suspended;
    logic              exec_run;
    logic [HALF_W-1:0] elapsed_low;
    logic              elapsed_borrow;
    logic [HALF_W-1:0] run_low;
    logic              run_borrow;
    logic [HALF_W-1:0] taken_high;
    logic [HALF_W-1:0] stamp_high;
    stamp_t            suspended;
  } job_time_t;

  // one total after its low half is added, the high half is added in stage 3
  typedef struct packed {
    logic [HALF_W-1:0] high;
    logic [HALF_W-1:0] add_high;
    logic              carry;
    logic [HALF_W-1:0] low;
  } job_sum_t;

  // one event in the payload pipeline, the submission fields travel beside it
  typedef struct packed {
    event_kind_e     kind;
    job_id_t         job;
    stamp_t          taken;
    stamp_t          suspended;
    kyl_binding_t    binding;
    logic            prof_valid;
    hcore_id_t       core;
    soft_idx_t       soft_core;
    ctx_idx_t        ctx;
    kyl_read_done_t  read_done;
    kyl_out_done_t   out_done;
    kyl_dec_result_t result;
  } job_event_t;

  // what an event does to its job, decided before the write-back
  typedef struct packed {
    logic                write;
    job_entry_t          entry;
    logic                set_state;
    job_state_e          next_state;
    logic                abortable;
    job_totals_t         totals;
    job_time_t           time_parts;
    logic                complete;
    cpl_status_e         status;
    logic                read;
    logic                three_sense;
    logic                release_slot;
    logic [BEAT_IDX_W:0] beats;
    logic                launch;
    hcore_id_t           core;
    logic                soft_launch;
    soft_idx_t           soft_core;
    ctx_idx_t            ctx;
    logic                enqueue;
    logic                advance;
    step_t               next_step;
    logic                set_deadline;
    stamp_t              deadline;
    logic                miscorrection;
    logic                hard_fail;
  } job_outcome_t;

  // high half of a total, saturated at 2^32 - 1
  function automatic stamp_t saturated_sum(job_sum_t sum);
    logic [HALF_W:0] high;
    high = {1'b0, sum.high} + {1'b0, sum.add_high} + (HALF_W + 1)'(sum.carry);
    return high[HALF_W] ? '1 : {high[HALF_W-1:0], sum.low};
  endfunction

endpackage
