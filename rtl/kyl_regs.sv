module kyl_regs
  import kyl_pkg::*;
#(
    localparam int unsigned RING_IDX_W = 17,
    localparam int unsigned RING_ENTRY_W = 16,
    localparam int unsigned SLOT_COUNT_W = SLOT_W + 1,
    localparam int unsigned REF_W = 8,
    localparam int unsigned TABLE_ID_W = 3
) (
    input logic clk,
    input logic rst_n,

    // apb slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // completion ring
    output logic                    ring_en,
    output logic [  AXI_ADDR_W-1:0] ring_base,
    output logic [  RING_IDX_W-1:0] ring_size,
    output logic [  RING_IDX_W-1:0] ring_head,
    input  logic [  RING_IDX_W-1:0] ring_tail,
    input  logic                    ring_stopped,
    input  logic                    ring_error,
    input  logic [RING_ENTRY_W-1:0] ring_error_entry,

    // recovery and time
    output logic   [     EPOCH_W-1:0] epoch,
    output logic   [SLOT_COUNT_W-1:0] slot_quota,
    input  logic   [SLOT_COUNT_W-1:0] free_slots,
    input  logic   [SLOT_COUNT_W-1:0] background_slots,
    input  stamp_t                    now,

    // abort request to the job table
    output logic    abort_valid,
    output job_id_t abort_job,
    input  logic    abort_ack,
    input  logic    abort_refused,

    // table window and commit requests to the configuration manager
    output logic                              tbl_req_valid,
    output kyl_tbl_write_t                    tbl_req,
    input  logic                              tbl_req_ack,
    input  logic                              tbl_req_refused,
    output logic                              commit_req_valid,
    output logic           [  TABLE_ID_W-1:0] commit_req_table,
    input  logic                              commit_req_ack,
    input  logic                              commit_req_refused,
    input  logic           [  NUM_TABLES-1:0] bank_current,
    input  logic           [NUM_PROFILES-1:0] bank_valid,
    output logic           [  TABLE_ID_W-1:0] refcount_table,
    output logic                              refcount_bank,
    input  logic           [       REF_W-1:0] refcount_value,

    // cores
    output logic [NUM_CORES-1:0] core_enable,
    input  logic [NUM_CORES-1:0] core_online,
    input  logic [NUM_CORES-1:0] core_draining,
    input  logic [NUM_CORES-1:0] drain_done,

    // read-level tracking
    output kyl_track_cfg_t                  track_cfg,
    input  level_t         [NUM_GROUPS-1:0] group_shift,
    output logic                            shift_wr_valid,
    output group_t                          shift_wr_group,
    output level_t                          shift_wr_shift,
    output logic                            acc_rd_valid,
    output group_t                          acc_rd_group,
    input  logic                            acc_rd_done,
    input  kyl_track_acc_t                  acc_rd_data,

    // event pulses
    input logic                   evt_completion,
    input logic                   evt_rejected,
    input logic                   evt_dup,
    input job_id_t                dup_job,
    input logic                   evt_tag_drop,
    input logic                   evt_read_error,
    input logic                   evt_miscorrection,
    input logic                   evt_dma_error,
    input logic                   evt_uncorrectable,
    input logic    [NUM_HARD-1:0] evt_hard_decode,
    input logic    [NUM_HARD-1:0] evt_hard_fail,
    input logic                   evt_sense_req,
    input logic                   evt_track_sample,
    input logic                   evt_track_stale,
    input logic                   evt_shift_change,

    output logic irq
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned NUM_COUNTERS = 14;
  localparam int unsigned EVT_W = 3;
  localparam int unsigned IRQ_W = 4;
  localparam int unsigned ERR_W = 2;
  localparam int unsigned COAL_COUNT_W = 8;
  localparam int unsigned COAL_TIMER_W = 24;
  localparam int unsigned RING_LO_W = 26;
  localparam int unsigned RING_ALIGN_W = AXI_ADDR_W / 2 - RING_LO_W;

  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h4B59_4C01;
  localparam logic [SLOT_COUNT_W-1:0] QUOTA_RESET = SLOT_COUNT_W'(48);
  localparam logic [SLOT_COUNT_W-1:0] QUOTA_MIN = SLOT_COUNT_W'(3);
  localparam logic [SLOT_COUNT_W-1:0] QUOTA_MAX = SLOT_COUNT_W'(NUM_SLOTS);
  localparam logic [COAL_COUNT_W-1:0] COAL_COUNT_RESET = COAL_COUNT_W'(1);
  localparam int unsigned FRACTION_W = $bits(track_cfg.fraction);
  localparam int unsigned TRACK_STEP_W = $bits(track_cfg.step);
  localparam logic [FRACTION_W-1:0] FRACTION_MAX = FRACTION_W'(16);
  localparam kyl_track_cfg_t TRACK_CFG_RESET = '{
      enable: 1'b0,
      polarity: 1'b0,
      window: TRACK_COUNT_W'(16),
      fraction: FRACTION_W'(2),
      floor_bits: TRACK_ACC_W'(8),
      step: TRACK_STEP_W'(1),
      lower: -level_t'(16),
      upper: level_t'(16)
  };

  // word addresses
  localparam logic [WORD_W-1:0] ADDR_ID = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] ADDR_CTRL = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] ADDR_EPOCH = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TIME = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] ADDR_IRQ_STATUS = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] ADDR_IRQ_ENABLE = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] ADDR_IRQ_COAL_COUNT = WORD_W'(12'h018 >> 2);
  localparam logic [WORD_W-1:0] ADDR_IRQ_COAL_TIMER = WORD_W'(12'h01C >> 2);
  localparam logic [WORD_W-1:0] ADDR_ERR_STATUS = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ERR_JOB = WORD_W'(12'h024 >> 2);
  localparam logic [WORD_W-1:0] ADDR_RING_BASE_LO = WORD_W'(12'h030 >> 2);
  localparam logic [WORD_W-1:0] ADDR_RING_BASE_HI = WORD_W'(12'h034 >> 2);
  localparam logic [WORD_W-1:0] ADDR_RING_SIZE = WORD_W'(12'h038 >> 2);
  localparam logic [WORD_W-1:0] ADDR_RING_HEAD = WORD_W'(12'h03C >> 2);
  localparam logic [WORD_W-1:0] ADDR_RING_TAIL = WORD_W'(12'h040 >> 2);
  localparam logic [WORD_W-1:0] ADDR_RING_STATUS = WORD_W'(12'h044 >> 2);
  localparam logic [WORD_W-1:0] ADDR_SLOT_QUOTA = WORD_W'(12'h050 >> 2);
  localparam logic [WORD_W-1:0] ADDR_SLOT_STATUS = WORD_W'(12'h054 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TBL_ADDR = WORD_W'(12'h060 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TBL_DATA0 = WORD_W'(12'h064 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TBL_DATA1 = WORD_W'(12'h068 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TBL_DATA2 = WORD_W'(12'h06C >> 2);
  localparam logic [WORD_W-1:0] ADDR_COMMIT = WORD_W'(12'h070 >> 2);
  localparam logic [WORD_W-1:0] ADDR_BANK_STATUS = WORD_W'(12'h074 >> 2);
  localparam logic [WORD_W-1:0] ADDR_REFCOUNT = WORD_W'(12'h078 >> 2);
  localparam logic [WORD_W-1:0] ADDR_CORE_ENABLE = WORD_W'(12'h080 >> 2);
  localparam logic [WORD_W-1:0] ADDR_CORE_STATUS = WORD_W'(12'h084 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ABORT = WORD_W'(12'h090 >> 2);
  localparam logic [WORD_W-1:0] ADDR_CNT_FIRST = WORD_W'(12'h0A0 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_CTRL = WORD_W'(12'h100 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_WINDOW = WORD_W'(12'h104 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_FRACTION = WORD_W'(12'h108 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_FLOOR = WORD_W'(12'h10C >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_STEP = WORD_W'(12'h110 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_LIMITS = WORD_W'(12'h114 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_GROUP = WORD_W'(12'h118 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_SHIFT = WORD_W'(12'h11C >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_ACC = WORD_W'(12'h120 >> 2);
  localparam logic [WORD_W-1:0] ADDR_TRACK_COUNT = WORD_W'(12'h124 >> 2);

  // counter order in the map
  localparam int unsigned CNT_COMPLETIONS = 0;
  localparam int unsigned CNT_REJECTED = 1;
  localparam int unsigned CNT_DUP_ID = 2;
  localparam int unsigned CNT_TAG_DROPS = 3;
  localparam int unsigned CNT_READ_ERRORS = 4;
  localparam int unsigned CNT_MISCORRECTIONS = 5;
  localparam int unsigned CNT_DMA_ERRORS = 6;
  localparam int unsigned CNT_UNCORRECTABLE = 7;
  localparam int unsigned CNT_HARD_DECODES = 8;
  localparam int unsigned CNT_HARD_FAILS = 9;
  localparam int unsigned CNT_SENSE_REQS = 10;
  localparam int unsigned CNT_TRACK_SAMPLES = 11;
  localparam int unsigned CNT_TRACK_STALE = 12;
  localparam int unsigned CNT_SHIFT_CHANGES = 13;

  localparam int unsigned ERR_DUP_ID = 0;
  localparam int unsigned ERR_RING = 1;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_REMOTE,
    APB_RESPOND
  } apb_state_e;

  typedef enum logic [1:0] {
    OWNER_TABLE,
    OWNER_COMMIT,
    OWNER_ABORT,
    OWNER_TRACK
  } owner_e;

  apb_state_e                                              apb_state;
  owner_e                                                  owner;
  logic                                                    setup;
  logic       [                WORD_W-1:0]                 word;
  logic                                                    access_read;
  logic                                                    access_write;
  logic                                                    local_write;
  logic                                                    decode_error;
  logic                                                    remote;
  logic       [            APB_DATA_W-1:0]                 read_value;
  logic                                                    known_address;
  logic                                                    read_only;
  logic                                                    write_refused;
  logic                                                    owner_ack;
  logic                                                    owner_refused;
  logic                                                    owner_done;
  logic                                                    abort_answered;
  logic                                                    abort_answer_refused;
  logic                                                    apb_error;
  logic                                                    response_error;
  logic       [            APB_DATA_W-1:0]                 response_data;

  // register state
  logic       [                 ERR_W-1:0]                 err_status;
  logic       [                 ERR_W-1:0]                 err_clear;
  logic       [                 ERR_W-1:0]                 err_set;
  job_id_t                                                 err_job;
  logic       [                 IRQ_W-1:0]                 irq_enable;
  logic       [                 IRQ_W-1:0]                 irq_status;
  logic       [                 IRQ_W-1:0]                 irq_clear;
  logic       [          COAL_COUNT_W-1:0]                 coal_count;
  logic       [          COAL_TIMER_W-1:0]                 coal_timer;
  logic       [             RING_LO_W-1:0]                 ring_base_lo;
  logic       [            APB_DATA_W-1:0]                 ring_base_hi;
  logic       [          RING_ENTRY_W-1:0]                 ring_entry;
  logic       [            PS_INDEX_W-1:0]                 tbl_index;
  logic                                                    tbl_bank;
  logic       [            TABLE_ID_W-1:0]                 tbl_table;
  logic       [            APB_DATA_W-1:0]                 tbl_data0;
  logic       [            APB_DATA_W-1:0]                 tbl_data1;
  logic       [PS_WORD_W-2*APB_DATA_W-1:0]                 tbl_data2;
  logic       [PS_WORD_W-2*APB_DATA_W-1:0]                 tbl_data2_pending;
  group_t                                                  track_group;
  logic                                                    window_word;
  logic                                                    window_count;
  logic       [            APB_DATA_W-1:0]                 window_value;

  // counters
  logic       [          NUM_COUNTERS-1:0][     EVT_W-1:0] evt_count;
  logic       [          NUM_COUNTERS-1:0][     EVT_W-1:0] evt_staged;
  logic       [          NUM_COUNTERS-1:0][     EVT_W-1:0] cnt_increment;
  logic       [          NUM_COUNTERS-1:0]                 cnt_hit;
  logic       [          NUM_COUNTERS-1:0]                 cnt_clear;
  logic       [          NUM_COUNTERS-1:0][APB_DATA_W-1:0] cnt_value;
  logic                                                    unused_inputs;

  // byte strobes and protection are ignored, every write is a whole word
  assign unused_inputs = ^{apb_pstrb, apb_pprot};

  // address decode
  assign setup = apb_psel && !apb_penable && (apb_state == APB_IDLE);
  assign word = apb_paddr[APB_ADDR_W-1:2];
  assign access_read = setup && !apb_pwrite;
  assign access_write = setup && apb_pwrite;

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_cnt_hit
    assign cnt_hit[i] = (word == ADDR_CNT_FIRST + WORD_W'(i));
  end

  always_comb begin
    known_address = 1'b1;
    read_only     = 1'b0;
    case (word)
      ADDR_ID, ADDR_TIME, ADDR_ERR_JOB, ADDR_RING_TAIL, ADDR_RING_STATUS, ADDR_SLOT_STATUS,
          ADDR_BANK_STATUS, ADDR_REFCOUNT, ADDR_CORE_STATUS: begin
        read_only = 1'b1;
      end
      ADDR_CTRL, ADDR_EPOCH, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_IRQ_COAL_COUNT,
          ADDR_IRQ_COAL_TIMER, ADDR_ERR_STATUS, ADDR_RING_BASE_LO, ADDR_RING_BASE_HI,
          ADDR_RING_SIZE, ADDR_RING_HEAD, ADDR_SLOT_QUOTA, ADDR_TBL_ADDR, ADDR_TBL_DATA0,
          ADDR_TBL_DATA1, ADDR_TBL_DATA2, ADDR_COMMIT, ADDR_CORE_ENABLE, ADDR_ABORT: begin
        read_only = 1'b0;
      end
      ADDR_TRACK_ACC, ADDR_TRACK_COUNT: begin
        read_only = 1'b1;
      end
      ADDR_TRACK_CTRL, ADDR_TRACK_WINDOW, ADDR_TRACK_FRACTION, ADDR_TRACK_FLOOR, ADDR_TRACK_STEP,
          ADDR_TRACK_LIMITS, ADDR_TRACK_GROUP, ADDR_TRACK_SHIFT: begin
        read_only = 1'b0;
      end
      default: begin
        known_address = |cnt_hit;
        read_only     = 1'b1;
      end
    endcase
  end

  // local refusals
  function automatic logic ring_size_ok(logic [RING_IDX_W-1:0] size);
    return (size > RING_IDX_W'(1)) && ((size & (size - 1'b1)) == '0);
  endfunction

  always_comb begin
    write_refused = 1'b0;
    case (word)
      ADDR_RING_BASE_LO, ADDR_RING_BASE_HI: write_refused = ring_en;
      ADDR_RING_SIZE: write_refused = ring_en || !ring_size_ok(apb_pwdata[RING_IDX_W-1:0]);
      ADDR_SLOT_QUOTA: begin
        write_refused = (apb_pwdata[SLOT_COUNT_W-1:0] < QUOTA_MIN) ||
            (apb_pwdata[SLOT_COUNT_W-1:0] > QUOTA_MAX);
      end
      ADDR_CORE_ENABLE: write_refused = (apb_pwdata[NUM_HARD-1:0] == '0);
      ADDR_TRACK_WINDOW: write_refused = (apb_pwdata[TRACK_COUNT_W-1:0] == '0);
      ADDR_TRACK_FRACTION: write_refused = (apb_pwdata[FRACTION_W-1:0] > FRACTION_MAX);
      ADDR_TRACK_STEP: write_refused = (apb_pwdata[TRACK_STEP_W-1:0] == '0);
      ADDR_TRACK_LIMITS: begin
        write_refused = level_t'(apb_pwdata[LEVEL_W-1:0]) >
            level_t'(apb_pwdata[2*LEVEL_W-1:LEVEL_W]);
      end
      default: write_refused = 1'b0;
    endcase
  end

  assign remote = apb_pwrite && ((word == ADDR_TBL_DATA2) || (word == ADDR_COMMIT) ||
      (word == ADDR_ABORT));
  assign window_word = (word == ADDR_TRACK_ACC) || (word == ADDR_TRACK_COUNT);
  assign decode_error = !known_address || (apb_pwrite && (read_only || write_refused));
  assign local_write = access_write && !decode_error && !remote;

  // read mux
  always_comb begin
    read_value = '0;
    case (word)
      ADDR_ID:             read_value = BLOCK_ID;
      ADDR_CTRL:           read_value[0] = ring_en;
      ADDR_EPOCH:          read_value[EPOCH_W-1:0] = epoch;
      ADDR_TIME:           read_value = now;
      ADDR_IRQ_STATUS:     read_value[IRQ_W-1:0] = irq_status;
      ADDR_IRQ_ENABLE:     read_value[IRQ_W-1:0] = irq_enable;
      ADDR_IRQ_COAL_COUNT: read_value[COAL_COUNT_W-1:0] = coal_count;
      ADDR_IRQ_COAL_TIMER: read_value[COAL_TIMER_W-1:0] = coal_timer;
      ADDR_ERR_STATUS:     read_value[ERR_W-1:0] = err_status;
      ADDR_ERR_JOB:        read_value[JOB_W-1:0] = err_job;
      ADDR_RING_BASE_LO:   read_value = {ring_base_lo, RING_ALIGN_W'(0)};
      ADDR_RING_BASE_HI:   read_value = ring_base_hi;
      ADDR_RING_SIZE:      read_value[RING_IDX_W-1:0] = ring_size;
      ADDR_RING_HEAD:      read_value[RING_IDX_W-1:0] = ring_head;
      ADDR_RING_TAIL:      read_value[RING_IDX_W-1:0] = ring_tail;
      ADDR_RING_STATUS: begin
        read_value[0] = ring_stopped;
        read_value[APB_DATA_W-1-:RING_ENTRY_W] = ring_entry;
      end
      ADDR_SLOT_QUOTA:     read_value[SLOT_COUNT_W-1:0] = slot_quota;
      ADDR_SLOT_STATUS: begin
        read_value[SLOT_COUNT_W-1:0] = free_slots;
        read_value[16+:SLOT_COUNT_W] = background_slots;
      end
      ADDR_TBL_ADDR: begin
        read_value[PS_INDEX_W-1:0] = tbl_index;
        read_value[12]             = tbl_bank;
        read_value[16+:TABLE_ID_W] = tbl_table;
      end
      ADDR_TBL_DATA0:      read_value = tbl_data0;
      ADDR_TBL_DATA1:      read_value = tbl_data1;
      ADDR_TBL_DATA2:      read_value[PS_WORD_W-2*APB_DATA_W-1:0] = tbl_data2;
      ADDR_BANK_STATUS: begin
        read_value[NUM_TABLES-1:0]  = bank_current;
        read_value[8+:NUM_PROFILES] = bank_valid;
      end
      ADDR_REFCOUNT:       read_value[REF_W-1:0] = refcount_value;
      ADDR_CORE_ENABLE:    read_value[NUM_CORES-1:0] = core_enable;
      ADDR_CORE_STATUS: begin
        read_value[NUM_CORES-1:0] = core_online;
        read_value[8+:NUM_CORES]  = core_draining;
      end
      ADDR_TRACK_CTRL:     read_value[1:0] = {track_cfg.polarity, track_cfg.enable};
      ADDR_TRACK_WINDOW:   read_value[TRACK_COUNT_W-1:0] = track_cfg.window;
      ADDR_TRACK_FRACTION: read_value[FRACTION_W-1:0] = track_cfg.fraction;
      ADDR_TRACK_FLOOR:    read_value[TRACK_ACC_W-1:0] = track_cfg.floor_bits;
      ADDR_TRACK_STEP:     read_value[TRACK_STEP_W-1:0] = track_cfg.step;
      ADDR_TRACK_LIMITS:   read_value[2*LEVEL_W-1:0] = {track_cfg.upper, track_cfg.lower};
      ADDR_TRACK_GROUP:    read_value[GROUP_W-1:0] = track_group;
      ADDR_TRACK_SHIFT:    read_value[LEVEL_W-1:0] = group_shift[track_group];
      default: begin
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (cnt_hit[i]) begin
            read_value = cnt_value[i];
          end
        end
      end
    endcase
  end

  // the job table answers an abort in the cycle it is presented, and the answer is registered here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_answered       <= 1'b0;
      abort_answer_refused <= 1'b0;
    end else begin
      abort_answered       <= abort_ack;
      abort_answer_refused <= abort_refused;
    end
  end

  // apb sequence: decode in the setup cycle, answer in the first access cycle or after the owner
  always_comb begin
    case (owner)
      OWNER_TABLE: begin
        owner_ack     = tbl_req_ack;
        owner_refused = tbl_req_refused;
      end
      OWNER_COMMIT: begin
        owner_ack     = commit_req_ack;
        owner_refused = commit_req_refused;
      end
      OWNER_TRACK: begin
        owner_ack     = acc_rd_done;
        owner_refused = 1'b0;
      end
      default: begin
        owner_ack     = abort_answered;
        owner_refused = abort_answer_refused;
      end
    endcase
  end

  // Table words, commits and aborts complete in the cycle of their answer, which leaves a flop of
  // the owner or of this unit. A window read completes in the cycle after the engine's answer.
  assign owner_done = (apb_state == APB_REMOTE) && (owner != OWNER_TRACK) && owner_ack;

  assign response_error = decode_error;
  assign response_data = (access_read && known_address) ? read_value : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state  <= APB_IDLE;
      owner      <= OWNER_TABLE;
      apb_prdata <= '0;
      apb_error  <= 1'b0;
    end else begin
      case (apb_state)
        APB_IDLE: begin
          if (setup) begin
            apb_error <= response_error;
            if ((apb_pwrite && remote && !decode_error) || (!apb_pwrite && window_word)) begin
              apb_state <= APB_REMOTE;
            end else begin
              apb_state <= APB_RESPOND;
            end
          end
        end
        APB_REMOTE: begin
          if (owner_done) begin
            apb_state <= APB_IDLE;
          end else if (owner_ack) begin
            apb_error <= 1'b0;
            apb_state <= APB_RESPOND;
          end
        end
        default: begin
          apb_error <= 1'b0;
          apb_state <= APB_IDLE;
        end
      endcase

      // owner and read data are loaded by separate statements outside the state case, because
      // loads in exclusive branches leave an x default in the equivalence reference
      if (access_read && window_word) begin
        owner <= OWNER_TRACK;
      end
      if (access_write && !decode_error && (word == ADDR_ABORT)) begin
        owner <= OWNER_ABORT;
      end
      if (access_write && !decode_error && (word == ADDR_COMMIT)) begin
        owner <= OWNER_COMMIT;
      end
      if (access_write && !decode_error && (word == ADDR_TBL_DATA2)) begin
        owner <= OWNER_TABLE;
      end

      if ((apb_state == APB_REMOTE) && !owner_done && owner_ack) begin
        apb_prdata <= window_value;
      end
      if (setup) begin
        apb_prdata <= response_data;
      end
    end
  end

  assign apb_pready  = (apb_state == APB_RESPOND) || owner_done;
  assign apb_pslverr = owner_done ? owner_refused : apb_error;

  // requests held until their owner answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_req_valid     <= 1'b0;
      commit_req_valid  <= 1'b0;
      commit_req_table  <= '0;
      abort_valid       <= 1'b0;
      abort_job         <= '0;
      tbl_data2_pending <= '0;
    end else begin
      if (access_write && !decode_error && (word == ADDR_TBL_DATA2)) begin
        tbl_req_valid     <= 1'b1;
        tbl_data2_pending <= apb_pwdata[PS_WORD_W-2*APB_DATA_W-1:0];
      end else if (tbl_req_ack) begin
        tbl_req_valid <= 1'b0;
      end

      if (access_write && !decode_error && (word == ADDR_COMMIT)) begin
        commit_req_valid <= 1'b1;
        commit_req_table <= apb_pwdata[TABLE_ID_W-1:0];
      end else if (commit_req_ack) begin
        commit_req_valid <= 1'b0;
      end

      // an abort is offered for one cycle only, because its answer reaches the slave a cycle late
      abort_valid <= access_write && !decode_error && (word == ADDR_ABORT);
      if (access_write && !decode_error && (word == ADDR_ABORT)) begin
        abort_job <= apb_pwdata[JOB_W-1:0];
      end
    end
  end

  // window reads wait for the engine's read port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_rd_valid <= 1'b0;
      acc_rd_group <= '0;
      window_count <= 1'b0;
    end else if (access_read && window_word) begin
      acc_rd_valid <= 1'b1;
      acc_rd_group <= track_group;
      window_count <= (word == ADDR_TRACK_COUNT);
    end else if (acc_rd_done) begin
      acc_rd_valid <= 1'b0;
    end
  end

  assign window_value = window_count ? APB_DATA_W'(acc_rd_data.count) :
      {acc_rd_data.acc_1to0, acc_rd_data.acc_0to1};

  assign tbl_req.table_id = table_e'(tbl_table);
  assign tbl_req.bank = tbl_bank;
  assign tbl_req.index = tbl_index;
  assign tbl_req.data = {tbl_data2_pending, tbl_data1, tbl_data0};
  assign refcount_table = tbl_table;
  assign refcount_bank = tbl_bank;

  // read-write registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_en      <= 1'b0;
      epoch        <= '0;
      irq_enable   <= '0;
      coal_count   <= COAL_COUNT_RESET;
      coal_timer   <= '0;
      ring_base_lo <= '0;
      ring_base_hi <= '0;
      ring_size    <= '0;
      ring_head    <= '0;
      slot_quota   <= QUOTA_RESET;
      tbl_table    <= '0;
      tbl_bank     <= 1'b0;
      tbl_data0    <= '0;
      tbl_data1    <= '0;
      core_enable  <= '1;
    end else if (local_write) begin
      case (word)
        ADDR_CTRL: ring_en <= apb_pwdata[0];
        ADDR_EPOCH: epoch <= apb_pwdata[EPOCH_W-1:0];
        ADDR_IRQ_ENABLE: irq_enable <= apb_pwdata[IRQ_W-1:0];
        ADDR_IRQ_COAL_COUNT: coal_count <= apb_pwdata[COAL_COUNT_W-1:0];
        ADDR_IRQ_COAL_TIMER: coal_timer <= apb_pwdata[COAL_TIMER_W-1:0];
        ADDR_RING_BASE_LO: ring_base_lo <= apb_pwdata[APB_DATA_W-1:RING_ALIGN_W];
        ADDR_RING_BASE_HI: ring_base_hi <= apb_pwdata;
        ADDR_RING_SIZE: ring_size <= apb_pwdata[RING_IDX_W-1:0];
        ADDR_RING_HEAD: ring_head <= apb_pwdata[RING_IDX_W-1:0];
        ADDR_SLOT_QUOTA: slot_quota <= apb_pwdata[SLOT_COUNT_W-1:0];
        ADDR_TBL_ADDR: begin
          tbl_bank  <= apb_pwdata[12];
          tbl_table <= apb_pwdata[16+:TABLE_ID_W];
        end
        ADDR_TBL_DATA0: tbl_data0 <= apb_pwdata;
        ADDR_TBL_DATA1: tbl_data1 <= apb_pwdata;
        ADDR_CORE_ENABLE: core_enable <= apb_pwdata[NUM_CORES-1:0];
        default: ;
      endcase
    end
  end

  assign ring_base = {ring_base_hi, ring_base_lo, RING_ALIGN_W'(0)};

  // tracking registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_cfg   <= TRACK_CFG_RESET;
      track_group <= '0;
    end else if (local_write) begin
      case (word)
        ADDR_TRACK_CTRL: begin
          track_cfg.enable   <= apb_pwdata[0];
          track_cfg.polarity <= apb_pwdata[1];
        end
        ADDR_TRACK_WINDOW: track_cfg.window <= apb_pwdata[TRACK_COUNT_W-1:0];
        ADDR_TRACK_FRACTION: track_cfg.fraction <= apb_pwdata[FRACTION_W-1:0];
        ADDR_TRACK_FLOOR: track_cfg.floor_bits <= apb_pwdata[TRACK_ACC_W-1:0];
        ADDR_TRACK_STEP: track_cfg.step <= apb_pwdata[TRACK_STEP_W-1:0];
        ADDR_TRACK_LIMITS: begin
          track_cfg.lower <= apb_pwdata[LEVEL_W-1:0];
          track_cfg.upper <= apb_pwdata[2*LEVEL_W-1:LEVEL_W];
        end
        ADDR_TRACK_GROUP: track_group <= apb_pwdata[GROUP_W-1:0];
        default: ;
      endcase
    end
  end

  // A shift write reaches the engine from a flop in the cycle that the access completes, the
  // cycle in which the interface says it takes effect.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_wr_valid <= 1'b0;
      shift_wr_group <= '0;
      shift_wr_shift <= '0;
    end else begin
      shift_wr_valid <= local_write && (word == ADDR_TRACK_SHIFT);
      if (local_write && (word == ADDR_TRACK_SHIFT)) begin
        shift_wr_group <= track_group;
        shift_wr_shift <= apb_pwdata[LEVEL_W-1:0];
      end
    end
  end

  // the index also advances on an accepted store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_index <= '0;
      tbl_data2 <= '0;
    end else if (local_write && (word == ADDR_TBL_ADDR)) begin
      tbl_index <= apb_pwdata[PS_INDEX_W-1:0];
    end else if (tbl_req_valid && tbl_req_ack && !tbl_req_refused) begin
      tbl_index <= tbl_index + 1'b1;
      tbl_data2 <= tbl_data2_pending;
    end
  end

  // write-one-to-clear takes effect in the first access cycle, off the address decode path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_clear <= '0;
      err_clear <= '0;
    end else begin
      irq_clear <= (local_write && (word == ADDR_IRQ_STATUS)) ? apb_pwdata[IRQ_W-1:0] : '0;
      err_clear <= (local_write && (word == ADDR_ERR_STATUS)) ? apb_pwdata[ERR_W-1:0] : '0;
    end
  end

  // status and error capture
  assign err_set[ERR_DUP_ID] = evt_dup;
  assign err_set[ERR_RING]   = ring_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status <= '0;
      err_job    <= '0;
      ring_entry <= '0;
    end else begin
      err_status <= (err_status & ~err_clear) | err_set;
      if (evt_dup) begin
        err_job <= dup_job;
      end
      if (ring_error) begin
        ring_entry <= ring_error_entry;
      end
    end
  end

  // completions reach the interrupt status from the staging flop, a cycle after the pulse
  kyl_regs_irq u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .completion  (evt_staged[CNT_COMPLETIONS][0]),
      .error       (|err_set),
      .drain       (|drain_done),
      .track       (evt_shift_change),
      .status_clear(irq_clear),
      .enable      (irq_enable),
      .coal_count  (coal_count),
      .coal_timer  (coal_timer),
      .status      (irq_status),
      .irq         (irq)
  );

  // event staging, one cycle ahead of the counters
  always_comb begin
    evt_count                     = '0;
    evt_count[CNT_COMPLETIONS]    = EVT_W'(evt_completion);
    evt_count[CNT_REJECTED]       = EVT_W'(evt_rejected);
    evt_count[CNT_DUP_ID]         = EVT_W'(evt_dup);
    evt_count[CNT_TAG_DROPS]      = EVT_W'(evt_tag_drop);
    evt_count[CNT_READ_ERRORS]    = EVT_W'(evt_read_error);
    evt_count[CNT_MISCORRECTIONS] = EVT_W'(evt_miscorrection);
    evt_count[CNT_DMA_ERRORS]     = EVT_W'(evt_dma_error);
    evt_count[CNT_UNCORRECTABLE]  = EVT_W'(evt_uncorrectable);
    evt_count[CNT_HARD_DECODES]   = EVT_W'($countones(evt_hard_decode));
    evt_count[CNT_HARD_FAILS]     = EVT_W'($countones(evt_hard_fail));
    evt_count[CNT_SENSE_REQS]     = EVT_W'(evt_sense_req);
    evt_count[CNT_TRACK_SAMPLES]  = EVT_W'(evt_track_sample);
    evt_count[CNT_TRACK_STALE]    = EVT_W'(evt_track_stale);
    evt_count[CNT_SHIFT_CHANGES]  = EVT_W'(evt_shift_change);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_staged <= '0;
    end else begin
      evt_staged <= evt_count;
    end
  end

  // The tracking events already leave flops of the engine, so they skip the staging flops to keep
  // the two-cycle figure of the engine's counts.
  always_comb begin
    cnt_increment = evt_staged;
    cnt_increment[CNT_TRACK_SAMPLES] = evt_count[CNT_TRACK_SAMPLES];
    cnt_increment[CNT_TRACK_STALE] = evt_count[CNT_TRACK_STALE];
    cnt_increment[CNT_SHIFT_CHANGES] = evt_count[CNT_SHIFT_CHANGES];
  end

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    assign cnt_clear[i] = access_read && cnt_hit[i];

    kyl_regs_counter #(
        .INC_W(EVT_W)
    ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(cnt_increment[i]),
        .clear    (cnt_clear[i]),
        .value    (cnt_value[i])
    );
  end

`ifndef SYNTHESIS
  // apb protocol seen from the slave
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |-> (apb_state == APB_IDLE))
  else $error("kyl_regs: setup phase while an access is open");
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("kyl_regs: setup phase not followed by an access phase");
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      {apb_paddr, apb_pwrite, apb_pwdata}
  ))
  else $error("kyl_regs: master changed an access before pready");
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable)
  else $error("kyl_regs: pready outside an access phase");
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable && !(!apb_pwrite && window_word) |-> ##[1:4] apb_pready)
  else $error("kyl_regs: access took more than four cycles");

  // owner requests
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_req_valid && !tbl_req_ack |=> tbl_req_valid && $stable(
      tbl_req
  ))
  else $error("kyl_regs: table write request dropped before its answer");
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_req_valid && !commit_req_ack |=> commit_req_valid && $stable(
      commit_req_table
  ))
  else $error("kyl_regs: commit request dropped before its answer");
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> abort_ack)
  else $error("kyl_regs: abort not answered in the cycle it was offered");
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |=> !abort_valid)
  else $error("kyl_regs: abort offered for more than one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tbl_req_valid, commit_req_valid, abort_valid, acc_rd_valid}
  ))
  else $error("kyl_regs: more than one owner request open");
  assert property (@(posedge clk) disable iff (!rst_n)
    (tbl_req_valid || commit_req_valid || abort_valid || acc_rd_valid) |->
    (apb_state == APB_REMOTE))
  else $error("kyl_regs: owner request without an open access");
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_state == APB_REMOTE) && (owner != OWNER_ABORT) |->
    (tbl_req_valid || commit_req_valid || acc_rd_valid))
  else $error("kyl_regs: open access without its owner request");
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_state == APB_REMOTE) && (owner == OWNER_ABORT) |-> abort_valid || abort_answered)
  else $error("kyl_regs: abort access without its answer in the next cycle");
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_ack |-> tbl_req_valid)
  else $error("kyl_regs: table write answer without a request");
  assert property (@(posedge clk) disable iff (!rst_n) commit_req_ack |-> commit_req_valid)
  else $error("kyl_regs: commit answer without a request");
  assert property (@(posedge clk) disable iff (!rst_n) abort_ack |-> abort_valid)
  else $error("kyl_regs: abort answer without a request");

  // tracking window: a read holds its group until the engine answers, and completes next cycle
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_rd_valid && !acc_rd_done |=> acc_rd_valid && $stable(
      acc_rd_group
  ))
  else $error("kyl_regs: window read dropped before its answer");
  assert property (@(posedge clk) disable iff (!rst_n) acc_rd_done |-> acc_rd_valid)
  else $error("kyl_regs: window read answer without a request");
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_rd_done |=> apb_pready && !apb_pslverr && (apb_prdata == $past(
      window_value
  )))
  else $error("kyl_regs: window read not completed with the engine's answer");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      acc_rd_valid
  ) |-> $past(
      access_read && window_word
  ))
  else $error("kyl_regs: window read raised without a read of TRACK_ACC or TRACK_COUNT");
  assert property (@(posedge clk) disable iff (!rst_n)
    shift_wr_valid |-> apb_pready && apb_pwrite && (word == ADDR_TRACK_SHIFT) && !apb_pslverr)
  else $error("kyl_regs: shift write outside the completion of a TRACK_SHIFT write");
  assert property (@(posedge clk) disable iff (!rst_n)
    (track_cfg.window != '0) && (track_cfg.step != '0) && (track_cfg.fraction <= FRACTION_MAX) &&
    (track_cfg.lower <= track_cfg.upper))
  else $error("kyl_regs: tracking register out of range");

  // register invariants
  assert property (@(posedge clk) disable iff (!rst_n) core_enable[NUM_HARD-1:0] != '0)
  else $error("kyl_regs: no hard core enabled");
  assert property (@(posedge clk) disable iff (!rst_n)
    (slot_quota >= QUOTA_MIN) && (slot_quota <= QUOTA_MAX))
  else $error("kyl_regs: slot quota out of range");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {apb_psel, apb_pready, tbl_req_valid, commit_req_valid, abort_valid, irq}
  ))
  else $error("kyl_regs: unknown control");
`endif

endmodule
