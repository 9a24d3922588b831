package kyl_par_pkg;

  import kyl_pkg::*;

  // accumulators
  localparam int unsigned NUM_ACC       = 4;
  localparam int unsigned ACC_W         = $clog2(NUM_ACC);
  localparam int unsigned ACC_WORDS     = SLOT_BEATS;
  localparam int unsigned ACC_DEPTH     = 2 * ACC_WORDS;
  localparam int unsigned ACC_WORDS_W   = BEAT_IDX_W;
  localparam int unsigned PAR_COUNT_W   = 8;
  localparam int unsigned PAR_WEIGHT_W  = 4;
  localparam int unsigned PAR_QUEUE     = 16;

  typedef logic [ACC_W-1:0]        acc_idx_t;
  typedef logic [ACC_WORDS_W-1:0]  acc_words_t;
  typedef logic [PAR_COUNT_W-1:0]  par_count_t;
  typedef logic [PAR_WEIGHT_W-1:0] par_weight_t;

  typedef enum logic [1:0] {
    PAR_NONE    = 2'd0,
    PAR_MEMBER  = 2'd1,
    PAR_COMBINE = 2'd2
  } par_role_e;

  typedef enum logic [1:0] {
    REC_NOTHING = 2'd0,
    REC_ADDED   = 2'd1,
    REC_FAILED  = 2'd2
  } par_record_e;

  // stream header fields that kyl_parity reads
  typedef struct packed {
    job_id_t                 job;
    step_t                   step;
    logic                    failed;
    par_role_e               par_role;
    acc_idx_t                par_acc;
  } kyl_par_hdr_t;

  // a stream waiting for its check
  typedef struct packed {
    logic                    member;
    acc_idx_t                acc;
    job_id_t                 job;
    logic                    last_step;
    logic                    failed;
    acc_words_t              words;
  } kyl_par_entry_t;

  // submission and completion with the parity fields, above the unchanged layouts
  typedef struct packed {
    logic                    par_even;
    logic                    read_lost;
    acc_idx_t                par_acc;
    par_role_e               par_role;
    kyl_sub_t                base;
  } kyl_par_sub_t;

  typedef struct packed {
    par_count_t              par_lost;
    par_count_t              par_failed;
    par_count_t              par_added;
    logic [5:0]              reserved;
    kyl_cpl_t                base;
  } kyl_par_cpl_t;

  // llr map word with the four parity weights in its reserved bits
  typedef struct packed {
    logic [5:0]                         reserved;
    logic [3:0][PAR_WEIGHT_W-1:0]       par_weight;
    logic [7:0][LLR_W-1:0]              three_sense;
    logic [1:0][LLR_W-1:0]              one_sense;
  } kyl_par_llr_map_t;

  // combine launch fields
  typedef struct packed {
    logic                    combine;
    logic                    read_lost;
    acc_idx_t                acc;
    par_weight_t             weight;
  } kyl_par_load_t;

  // register map
  localparam logic [APB_ADDR_W-1:0] PAR_ADDR_CNT_COMMITS = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] PAR_ADDR_CNT_DROPS   = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] PAR_ADDR_OPEN        = 12'h140;
  localparam logic [APB_ADDR_W-1:0] PAR_ADDR_CLOSE       = 12'h144;
  localparam logic [APB_ADDR_W-1:0] PAR_ADDR_STATUS      = 12'h150;
  localparam logic [APB_ADDR_W-1:0] PAR_ADDR_COUNTS      = 12'h160;

  // weight bound by a combine: 0 with a lost member, else by failed members
  // verilator lint_off UNUSEDSIGNAL
  // only the weights of the map word are needed
  function automatic par_weight_t par_weight_of(kyl_par_llr_map_t map, par_count_t failed,
                                                par_count_t lost);
    if (lost != '0) return '0;
    if (failed >= par_count_t'(3)) return map.par_weight[3];
    return map.par_weight[failed[1:0]];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // channel llr plus or minus the weight, saturated to the llr range
  function automatic logic [LLR_W-1:0] par_combine_llr(logic [LLR_W-1:0] llr, logic acc_bit,
                                                       par_weight_t weight);
    logic signed [LLR_W+1:0] channel;
    logic signed [LLR_W+1:0] bias;
    logic signed [LLR_W+1:0] sum;
    channel = {{2{llr[LLR_W-1]}}, llr};
    bias = {3'b000, weight};
    sum = acc_bit ? channel - bias : channel + bias;
    if (sum > 7'sd15) return 5'sd15;
    if (sum < -7'sd15) return -5'sd15;
    return sum[LLR_W-1:0];
  endfunction

endpackage
