module kyl_hard_core
  import kyl_pkg::*;
  import kyl_hard_pkg::*;
#(
    parameter int unsigned CORE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // load from the hard loader
    input  logic           load_valid,
    output logic           load_ready,
    input  beat_t          load_data,
    input  logic           load_last,
    input  kyl_hard_load_t load_desc,

    // status
    output logic core_free,
    output logic idle,

    // schedule cache fill
    output logic           fill_req_valid,
    input  logic           fill_req_ready,
    output kyl_fill_req_t  fill_req,
    input  logic           fill_word_valid,
    input  kyl_fill_word_t fill_word,

    // commit of a profile bank
    input logic      commit_valid,
    input prof_idx_t commit_profile,
    input logic      commit_bank,

    // failed decodes
    output logic            result_valid,
    input  logic            result_ready,
    output kyl_dec_result_t result,

    // decisions of a successful decode
    output logic         out_valid,
    input  logic         out_ready,
    output beat_t        out_data,
    output logic         out_last,
    output kyl_dec_hdr_t out_hdr
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned BEATS_W = BEAT_IDX_W + 1;

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_LOAD,
    BUF_READY,
    BUF_DECODE,
    BUF_DONE,
    BUF_OUT
  } buf_state_e;

  typedef struct packed {
    logic  last;
    beat_t data;
  } out_beat_t;

  // buffers
  buf_state_e     [     BUFFERS-1:0]                buf_state;
  buf_state_e     [     BUFFERS-1:0]                buf_state_next;
  kyl_hard_load_t [     BUFFERS-1:0]                buf_desc;
  logic           [     BUFFERS-1:0][  BEATS_W-1:0] buf_beats;
  logic           [     BUFFERS-1:0]                buf_success;
  logic           [     BUFFERS-1:0][   ITER_W-1:0] buf_sweeps;
  logic           [     BUFFERS-1:0][    SYN_W-1:0] buf_weight;
  logic           [     BUFFERS-1:0]                buf_free;
  logic           [     BUFFERS-1:0]                buf_ready;
  logic           [     BUFFERS-1:0]                buf_fail;
  logic           [     BUFFERS-1:0]                buf_pass;

  // load
  logic                                             loading;
  logic                                             loading_next;
  logic                                             ready_next;
  logic                                             free_next;
  logic                                             load_buf;
  logic                                             load_fire;
  logic                                             load_first;
  logic           [   CW_ADDR_W-1:0]                load_address;
  logic                                             first_ready;

  // caches
  logic           [     BUFFERS-1:0]                cache_claim;
  logic           [     BUFFERS-1:0]                cache_fill_needed;
  prof_idx_t      [     BUFFERS-1:0]                cache_fill_profile;
  logic           [     BUFFERS-1:0]                cache_fill_bank;
  logic           [     BUFFERS-1:0]                cache_fill_start;
  logic           [     BUFFERS-1:0]                cache_fill_write;
  logic           [     BUFFERS-1:0]                cache_complete;
  kyl_prof_hdr_t  [     BUFFERS-1:0]                cache_header;
  logic           [     BUFFERS-1:0]                cache_read;
  kyl_hard_word_t [     BUFFERS-1:0]                cache_word;
  logic                                             fill_open;
  logic                                             fill_buf;
  logic                                             fill_req_buf;
  logic                                             fill_accept;
  logic                                             fill_target;
  logic                                             fill_take;
  logic                                             fill_mine;

  // codeword buffers
  logic           [     BUFFERS-1:0]                cw_y_write;
  logic           [     BUFFERS-1:0][    BANKS-1:0] cw_x_write;
  logic           [     BUFFERS-1:0][CW_ADDR_W-1:0] cw_write_address;
  beat_t          [     BUFFERS-1:0]                cw_write_data;
  logic           [     BUFFERS-1:0]                cw_read;
  logic           [     BUFFERS-1:0][CW_ADDR_W-1:0] cw_read_address;
  beat_t          [     BUFFERS-1:0]                cw_x_data;
  beat_t          [     BUFFERS-1:0]                cw_y_data;

  // syndrome build
  logic           [     BUFFERS-1:0]                build_candidate;
  logic                                             build_pick;
  logic                                             build_start;
  logic                                             build_buf;
  logic                                             build_busy;
  logic                                             build_running;
  logic                                             build_held;
  logic                                             build_loading;
  logic           [     BEATS_W-1:0]                build_available;
  logic                                             build_cache_read;
  logic           [CACHE_ADDR_W-1:0]                build_cache_address;
  logic                                             build_y_read;
  logic           [   CW_ADDR_W-1:0]                build_y_read_address;

  // engine
  logic                                             active;
  logic                                             start;
  logic                                             start_buf;
  logic                                             engine_busy;
  logic                                             engine_done;
  logic                                             engine_success;
  logic           [      ITER_W-1:0]                engine_sweeps;
  logic           [       SYN_W-1:0]                engine_weight;
  logic                                             engine_cache_read;
  logic           [CACHE_ADDR_W-1:0]                engine_cache_address;
  logic                                             engine_cw_read;
  logic           [   CW_ADDR_W-1:0]                engine_cw_read_address;
  logic           [       BANKS-1:0]                engine_x_write;
  logic           [   CW_ADDR_W-1:0]                engine_x_write_address;
  beat_t                                            engine_x_write_data;
  logic                                             older_done;

  // syndrome
  logic                                             syndrome_load;
  logic           [       PAIRS-1:0]                syndrome_read_valid;
  logic           [       PAIRS-1:0][    ROW_W-1:0] syndrome_read_row;
  logic           [       PAIRS-1:0][    LANES-1:0] syndrome_read_data;
  logic                                             syndrome_zero;
  logic                                             land_valid;
  kyl_hard_circ_t [       PAIRS-1:0]                land_circ;
  logic           [       LANES-1:0]                land_flips;
  column_words_t                                    column_words;
  logic           [       ROW_W-1:0]                count_row;
  logic           [       LANES-1:0]                count_data;

  // unload and result
  logic                                             unload_active;
  logic                                             unload_buf;
  logic           [     BEATS_W-1:0]                unload_issued;
  logic                                             unload_read;
  logic                                             unload_read_last;
  logic                                             unload_returning;
  logic                                             unload_returning_last;
  logic           [ OUT_LEVEL_W-1:0]                unload_credit;
  logic                                             out_fire;
  logic                                             out_push_ready;
  out_beat_t                                        out_push;
  out_beat_t                                        out_head;
  logic           [ OUT_LEVEL_W-1:0]                out_level;
  logic                                             result_buf;
  beat_t                                            tail_mask;
  z_sel_e                                           unload_z;
  logic           [  BANK_IDX_W-1:0]                unload_columns;
  logic                                             unused_levels;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_flags
    assign buf_free[b]  = (buf_state[b] == BUF_FREE);
    assign buf_ready[b] = (buf_state[b] == BUF_READY) && build_held && (build_buf == 1'(b));
    assign buf_fail[b]  = (buf_state[b] == BUF_DONE) && !buf_success[b];
    assign buf_pass[b]  = (buf_state[b] == BUF_DONE) && buf_success[b];
  end

  // status, low in reset like every ready
  assign loading = (buf_state[0] == BUF_LOAD) || (buf_state[1] == BUF_LOAD);
  assign idle    = rst_n && (buf_free == '1);

  // load_ready and core_free are flops set from the buffer states of the next cycle
  always_comb begin
    logic any_free;
    loading_next = 1'b0;
    any_free = 1'b0;
    for (int b = 0; b < BUFFERS; b++) begin
      loading_next |= (buf_state_next[b] == BUF_LOAD);
      any_free |= (buf_state_next[b] == BUF_FREE);
    end
    ready_next = loading_next || any_free;
    free_next  = !loading_next && any_free;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ready <= 1'b0;
      core_free  <= 1'b0;
    end else begin
      load_ready <= ready_next;
      core_free  <= free_next;
    end
  end

  // load into the free buffer, or on into the one being loaded
  assign load_fire  = load_valid && load_ready;
  assign load_first = load_fire && !loading;
  assign load_buf   = loading ? (buf_state[1] == BUF_LOAD) : !buf_free[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_address <= '0;
    end else if (load_fire) begin
      load_address <= load_last ? '0 : load_address + 1'b1;
    end
  end

  // buffer states
  always_comb begin
    buf_state_next = buf_state;
    for (int b = 0; b < BUFFERS; b++) begin
      if (load_fire && (load_buf == 1'(b))) begin
        buf_state_next[b] = load_last ? BUF_READY : BUF_LOAD;
      end
      if (start && (start_buf == 1'(b))) begin
        buf_state_next[b] = BUF_DECODE;
      end
      if (engine_done && (active == 1'(b))) begin
        buf_state_next[b] = BUF_DONE;
      end
      if (unload_active && (unload_buf == 1'(b)) && out_fire && out_last) begin
        buf_state_next[b] = BUF_FREE;
      end else if (!unload_active && buf_pass[b] && (!buf_pass[1-b] || (older_done == 1'(b)))) begin
        buf_state_next[b] = BUF_OUT;
      end
      if (result_valid && result_ready && (result_buf == 1'(b))) begin
        buf_state_next[b] = BUF_FREE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_state   <= {BUFFERS{BUF_FREE}};
      buf_beats   <= '0;
      buf_success <= '0;
      buf_sweeps  <= '0;
      buf_weight  <= '0;
      first_ready <= 1'b0;
      older_done  <= 1'b0;
    end else begin
      buf_state <= buf_state_next;
      for (int b = 0; b < BUFFERS; b++) begin
        if (load_fire && (load_buf == 1'(b)) && load_last) begin
          buf_beats[b] <= BEATS_W'(load_address) + 1'b1;
          if (buf_state[1-b] != BUF_READY) begin
            first_ready <= 1'(b);
          end
        end
        if (engine_done && (active == 1'(b))) begin
          buf_success[b] <= engine_success;
          buf_sweeps[b]  <= engine_sweeps;
          buf_weight[b]  <= engine_weight;
          if ((buf_state[1-b] != BUF_DONE) && (buf_state[1-b] != BUF_OUT)) begin
            older_done <= 1'(b);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_first) begin
      buf_desc[load_buf] <= load_desc;
    end
  end

  // schedule caches, one per buffer
  assign fill_accept = fill_req_valid && fill_req_ready;
  assign fill_mine   = fill_word_valid && (fill_word.dest == CORE_W'(CORE_ID));
  assign fill_take   = fill_mine && (fill_open || fill_accept);
  assign fill_target = fill_open ? fill_buf : fill_req_buf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_req_valid <= 1'b0;
      fill_req_buf   <= 1'b0;
      fill_open      <= 1'b0;
      fill_buf       <= 1'b0;
    end else begin
      if (fill_accept) begin
        fill_req_valid <= 1'b0;
        fill_open      <= !(fill_take && fill_word.last);
        fill_buf       <= fill_req_buf;
      end else if (fill_take && fill_word.last) begin
        fill_open <= 1'b0;
      end
      if (!fill_req_valid && !fill_open && (cache_fill_needed != '0)) begin
        fill_req_valid <= 1'b1;
        fill_req_buf   <= !cache_fill_needed[0];
      end
    end
  end

  assign fill_req.profile   = cache_fill_profile[fill_req_buf];
  assign fill_req.bank      = cache_fill_bank[fill_req_buf];
  assign fill_req.soft_list = 1'b0;
  assign fill_req.host      = 1'b0;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_cache
    logic                    building_here;
    logic                    decoding_here;
    logic [CACHE_ADDR_W-1:0] read_address;

    assign building_here       = build_running && (build_buf == 1'(b));
    assign decoding_here       = engine_cache_read && (active == 1'(b));
    assign cache_claim[b]      = load_first && (load_buf == 1'(b));
    assign cache_fill_start[b] = fill_accept && (fill_req_buf == 1'(b));
    assign cache_fill_write[b] = fill_take && (fill_target == 1'(b));
    assign cache_read[b]       = building_here ? build_cache_read : decoding_here;
    assign read_address        = building_here ? build_cache_address : engine_cache_address;

    kyl_hard_cache u_cache (
        .clk           (clk),
        .rst_n         (rst_n),
        .claim         (cache_claim[b]),
        .claim_profile (load_desc.profile),
        .claim_bank    (load_desc.bank),
        .claim_gen     (load_desc.gen),
        .fill_needed   (cache_fill_needed[b]),
        .fill_profile  (cache_fill_profile[b]),
        .fill_bank     (cache_fill_bank[b]),
        .fill_start    (cache_fill_start[b]),
        .fill_write    (cache_fill_write[b]),
        .fill_word     (fill_word),
        .commit_valid  (commit_valid),
        .commit_profile(commit_profile),
        .commit_bank   (commit_bank),
        .complete      (cache_complete[b]),
        .header        (cache_header[b]),
        .read          (cache_read[b]),
        .read_address  (read_address),
        .read_word     (cache_word[b])
    );
  end

  // codeword buffer ports
  for (genvar b = 0; b < BUFFERS; b++) begin : g_cw
    logic loading_here;
    logic decoding_here;
    logic building_here;

    assign loading_here = load_fire && (load_buf == 1'(b));
    assign decoding_here = (buf_state[b] == BUF_DECODE);
    assign building_here = build_running && (build_buf == 1'(b));

    assign cw_y_write[b] = loading_here;
    assign cw_x_write[b] = loading_here ? '1 : (decoding_here ? engine_x_write : '0);
    assign cw_write_address[b] = loading_here ? load_address : engine_x_write_address;
    assign cw_write_data[b] = loading_here ? load_data : engine_x_write_data;
    always_comb begin
      if (decoding_here) begin
        cw_read[b]         = engine_cw_read;
        cw_read_address[b] = engine_cw_read_address;
      end else if (building_here) begin
        cw_read[b]         = build_y_read;
        cw_read_address[b] = build_y_read_address;
      end else begin
        cw_read[b]         = unload_read && (unload_buf == 1'(b));
        cw_read_address[b] = CW_ADDR_W'(unload_issued);
      end
    end

    kyl_hard_cwbuf u_cwbuf (
        .clk          (clk),
        .rst_n        (rst_n),
        .y_write      (cw_y_write[b]),
        .x_write      (cw_x_write[b]),
        .write_address(cw_write_address[b]),
        .write_data   (cw_write_data[b]),
        .read         (cw_read[b]),
        .read_address (cw_read_address[b]),
        .x_data       (cw_x_data[b]),
        .y_data       (cw_y_data[b])
    );
  end

  // build in load order, unless the older buffer's cache is still filling
  // a buffer can be built while its load goes on, so the decode takes the buffer that was built
  for (genvar b = 0; b < BUFFERS; b++) begin : g_candidate
    assign build_candidate[b] = ((buf_state[b] == BUF_LOAD) || (buf_state[b] == BUF_READY)) &&
        cache_complete[b];
  end

  assign build_pick = (build_candidate[first_ready] && (buf_state[first_ready] == BUF_READY)) ?
      first_ready : !build_candidate[0];
  assign build_start = !build_busy && (build_candidate != '0);
  assign build_running = build_busy && !build_held;
  assign build_loading = (buf_state[build_buf] == BUF_LOAD);
  assign build_available = build_loading ? BEATS_W'(load_address) : buf_beats[build_buf];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_buf <= 1'b0;
    end else if (build_start) begin
      build_buf <= build_pick;
    end
  end

  // decode the built buffer once its load has ended
  assign start_buf = build_buf;
  assign start     = !engine_busy && (buf_ready != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (start) begin
      active <= start_buf;
    end
  end

  kyl_hard_engine u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .header         (cache_header[start_buf]),
      .beats          (buf_beats[start_buf]),
      .column_words   (column_words),
      .busy           (engine_busy),
      .done           (engine_done),
      .done_success   (engine_success),
      .done_sweeps    (engine_sweeps),
      .done_weight    (engine_weight),
      .cache_read     (engine_cache_read),
      .cache_address  (engine_cache_address),
      .cache_word     (cache_word[active]),
      .cw_read        (engine_cw_read),
      .cw_read_address(engine_cw_read_address),
      .x_word         (cw_x_data[active]),
      .y_word         (cw_y_data[active]),
      .x_write        (engine_x_write),
      .x_write_address(engine_x_write_address),
      .x_write_data   (engine_x_write_data),
      .syndrome_load  (syndrome_load),
      .read_valid     (syndrome_read_valid),
      .read_row       (syndrome_read_row),
      .read_data      (syndrome_read_data),
      .syndrome_zero  (syndrome_zero),
      .land_valid     (land_valid),
      .land_circ      (land_circ),
      .land_flips     (land_flips),
      .count_row      (count_row),
      .count_data     (count_data)
  );

  // syndrome of the decode, and of the spare buffer built while it loads
  kyl_hard_syndrome u_syndrome (
      .clk               (clk),
      .rst_n             (rst_n),
      .build_start       (build_start),
      .build_header      (cache_header[build_pick].hdr0),
      .build_busy        (build_busy),
      .build_held        (build_held),
      .build_column_words(column_words),
      .build_loading     (build_loading),
      .build_available   (build_available),
      .cache_read        (build_cache_read),
      .cache_address     (build_cache_address),
      .cache_word        (cache_word[build_buf]),
      .y_read            (build_y_read),
      .y_read_address    (build_y_read_address),
      .y_word            (cw_y_data[build_buf]),
      .load              (syndrome_load),
      .read_valid        (syndrome_read_valid),
      .read_row          (syndrome_read_row),
      .read_data         (syndrome_read_data),
      .zero              (syndrome_zero),
      .land_valid        (land_valid),
      .land_circ         (land_circ),
      .land_flips        (land_flips),
      .count_row         (count_row),
      .count_data        (count_data)
  );

  // unload reads run ahead while the fifo has room for all of them in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_active <= 1'b0;
      unload_buf    <= 1'b0;
    end else if (unload_active) begin
      if (out_fire && out_last) begin
        unload_active <= 1'b0;
      end
    end else if (buf_pass != '0) begin
      unload_active <= 1'b1;
      unload_buf    <= (buf_pass[0] && buf_pass[1]) ? older_done : buf_pass[1];
    end
  end

  assign unload_read = unload_active && (buf_state[unload_buf] == BUF_OUT) &&
      (unload_issued != buf_beats[unload_buf]) && (unload_credit != OUT_LEVEL_W'(OUT_DEPTH));
  assign unload_read_last = (unload_issued == buf_beats[unload_buf] - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_issued         <= '0;
      unload_credit         <= '0;
      unload_returning      <= 1'b0;
      unload_returning_last <= 1'b0;
    end else begin
      if (out_fire && out_last) begin
        unload_issued <= '0;
      end else if (unload_read) begin
        unload_issued <= unload_issued + 1'b1;
      end
      if (unload_read != out_fire) begin
        unload_credit <= unload_read ? unload_credit + 1'b1 : unload_credit - 1'b1;
      end
      unload_returning      <= unload_read;
      unload_returning_last <= unload_read_last;
    end
  end

  // lanes past N in the last word leave as zeros, whatever the slot held there
  assign unload_z = cache_header[unload_buf].hdr0.z_sel;
  assign unload_columns = cache_header[unload_buf].hdr0.nb[BANK_IDX_W-1:0];

  always_comb begin
    logic [BANK_IDX_W-1:0] tail_banks;
    case (unload_z)
      Z_64: tail_banks = unload_columns;
      Z_128: tail_banks = {unload_columns[BANK_IDX_W-2:0], 1'b0};
      default: tail_banks = {unload_columns[0], 2'b00};
    endcase
    for (int bank = 0; bank < BANKS; bank++) begin
      tail_mask[bank*BANK_W+:BANK_W] = {BANK_W{(tail_banks == '0) ||
          (BANK_IDX_W'(bank) < tail_banks)}};
    end
  end

  assign out_push.data = cw_x_data[unload_buf] & (unload_returning_last ? tail_mask : '1);
  assign out_push.last = unload_returning_last;

  kyl_fifo #(
      .T    (out_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(unload_returning),
      .push_ready(out_push_ready),
      .push_data (out_push),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (out_head),
      .level     (out_level)
  );

  assign out_fire           = out_valid && out_ready;
  assign out_data           = out_head.data;
  assign out_last           = out_head.last;
  assign unused_levels      = ^{out_level, out_push_ready};

  assign out_hdr.job        = buf_desc[unload_buf].job;
  assign out_hdr.core       = CORE_W'(CORE_ID);
  assign out_hdr.slot       = buf_desc[unload_buf].slot;
  assign out_hdr.profile    = buf_desc[unload_buf].profile;
  assign out_hdr.bank       = buf_desc[unload_buf].bank;
  assign out_hdr.step       = buf_desc[unload_buf].step;
  assign out_hdr.decoder    = DECODER_HARD;
  assign out_hdr.iterations = buf_sweeps[unload_buf];
  assign out_hdr.suspended  = '0;
  assign out_hdr.buf_addr   = buf_desc[unload_buf].buf_addr;

  // result of a failed decode, held until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_buf   <= 1'b0;
    end else if (result_valid) begin
      if (result_ready) begin
        result_valid <= 1'b0;
      end
    end else if (buf_fail != '0) begin
      result_valid <= 1'b1;
      result_buf   <= (buf_fail[0] && buf_fail[1]) ? older_done : buf_fail[1];
    end
  end

  assign result.job             = buf_desc[result_buf].job;
  assign result.core            = CORE_W'(CORE_ID);
  assign result.success         = 1'b0;
  assign result.iterations      = buf_sweeps[result_buf];
  assign result.syndrome_weight = buf_weight[result_buf];
  assign result.suspended       = '0;

`ifndef SYNTHESIS
  // load
  assert property (@(posedge clk) disable iff (!rst_n) load_first |-> buf_free[load_buf])
  else $error("kyl_hard_core: load into a busy buffer");
  assert property (@(posedge clk) disable iff (!rst_n)
    load_fire && !load_first |-> (load_desc == buf_desc[load_buf]))
  else $error("kyl_hard_core: load descriptor changed inside a load");
  assert property (@(posedge clk) disable iff (!rst_n)
    load_fire |-> ({1'b0, load_address} < BEATS_W'(CW_WORDS)))
  else $error("kyl_hard_core: load longer than a slot");
  // the status flops match the buffer states from the second cycle after reset on
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (load_ready == (loading || (buf_free != '0))) &&
      (core_free == (!loading && (buf_free != '0))))
  else $error("kyl_hard_core: load_ready or core_free differs from the buffer states");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid && !load_ready |=> load_valid)
  else $error("kyl_hard_core: load_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid && !load_ready |=> $stable(
      load_data
  ) && $stable(
      load_last
  ))
  else $error("kyl_hard_core: load beat changed while waiting");

  // buffers
  assert property (@(posedge clk) disable iff (!rst_n)
    !((buf_state[0] == BUF_LOAD) && (buf_state[1] == BUF_LOAD)))
  else $error("kyl_hard_core: two loads at once");
  assert property (@(posedge clk) disable iff (!rst_n)
    !((buf_state[0] == BUF_DECODE) && (buf_state[1] == BUF_DECODE)))
  else $error("kyl_hard_core: two buffers decoding");
  assert property (@(posedge clk) disable iff (!rst_n)
    !((buf_state[0] == BUF_OUT) && (buf_state[1] == BUF_OUT)))
  else $error("kyl_hard_core: two buffers unloading");
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_busy |-> (buf_state[active] == BUF_DECODE))
  else $error("kyl_hard_core: engine runs without its buffer");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> cache_complete[start_buf])
  else $error("kyl_hard_core: decode started without a complete cache");

  // build
  assert property (@(posedge clk) disable iff (!rst_n) build_busy |->
      ((buf_state[build_buf] == BUF_LOAD) || (buf_state[build_buf] == BUF_READY)) &&
      cache_complete[build_buf])
  else $error("kyl_hard_core: build of a buffer that is neither loading nor loaded");
  assert property (@(posedge clk) disable iff (!rst_n)
    build_running |-> !(engine_cache_read && (active == build_buf)))
  else $error("kyl_hard_core: build and decode read the same cache");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (buf_beats[start_buf] == beats_of(
      cache_header[start_buf].hdr0
  )))
  else $error("kyl_hard_core: load length differs from the profile");

  // fill
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_req_valid && !fill_req_ready |=> fill_req_valid && $stable(
      fill_req
  ))
  else $error("kyl_hard_core: fill request changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) fill_mine |-> fill_open || fill_accept)
  else $error("kyl_hard_core: fill word without an open fill");
  assert property (@(posedge clk) disable iff (!rst_n) fill_accept |-> !fill_open)
  else $error("kyl_hard_core: second fill while one is open");

  // output and result
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> unload_active && (buf_state[unload_buf] == BUF_OUT) && buf_success[unload_buf])
  else $error("kyl_hard_core: output without a successful decode");
  assert property (@(posedge clk) disable iff (!rst_n) unload_returning |-> out_push_ready)
  else $error("kyl_hard_core: output fifo overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_last
  ) && $stable(
      out_hdr
  ))
  else $error("kyl_hard_core: output beat changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && !result_ready |=> result_valid && $stable(
      result
  ))
  else $error("kyl_hard_core: result changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> (buf_state[result_buf] == BUF_DONE) && !buf_success[result_buf])
  else $error("kyl_hard_core: result for a buffer without a failed decode");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {load_valid, fill_req_ready, fill_word_valid, commit_valid, result_ready, out_ready}
  ))
  else $error("kyl_hard_core: unknown control input");
`endif

endmodule
