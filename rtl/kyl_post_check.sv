module kyl_post_check
  import kyl_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            in_valid,
    output logic                                            in_ready,
    input  beat_t                                           in_data,
    input  logic                                            in_last,
    input  kyl_dec_hdr_t                                    in_hdr,
    input  kyl_prof_hdr_t [NUM_PROFILES-1:0][NUM_BANKS-1:0] prof_hdr,
    output logic                                            sb_req_valid,
    input  logic                                            sb_req_ready,
    output kyl_sb_req_t                                     sb_req,
    input  logic                                            sb_rsp_valid,
    input  beat_t                                           sb_rsp_data,
    output logic                                            wr_valid,
    input  logic                                            wr_ready,
    output beat_t                                           wr_data,
    output logic          [  BEAT_BYTES-1:0]                wr_strb,
    output logic                                            wr_last,
    output logic          [    BEAT_IDX_W:0]                wr_beats,
    output kyl_dec_hdr_t                                    wr_hdr,
    output logic                                            check_valid,
    input  logic                                            check_ready,
    output kyl_check_t                                      check_data
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned CHECK_DEPTH = 8;
  localparam int unsigned READ_DEPTH = 4;
  localparam int unsigned READ_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OWED_W = $clog2(CHECK_DEPTH + 1);
  localparam int unsigned BYTE_COUNT_W = 14;
  localparam int unsigned BEAT_BYTES_W = $clog2(BEAT_BYTES) + 1;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned LANES = BEAT_W / LANE_W;
  localparam int unsigned CHUNK_W = 32;
  localparam int unsigned CHUNKS = BEAT_W / CHUNK_W;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_W + 1);
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_W + 1);
  localparam int unsigned CRC_BYTES = 4;

  typedef logic [BYTE_COUNT_W-1:0] byte_count_t;
  typedef logic [BEAT_BYTES_W-1:0] beat_bytes_t;
  typedef logic [CHUNK_COUNT_W-1:0] chunk_count_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;
  typedef logic [CORR_W-1:0] corr_t;

  typedef struct packed {
    beat_t                 data;
    logic [BEAT_BYTES-1:0] strb;
    logic                  last;
    logic [BEAT_IDX_W:0]   beats;
    kyl_dec_hdr_t          hdr;
  } out_beat_t;

  typedef struct packed {
    beat_t                 data;
    kyl_dec_hdr_t          hdr;
    beat_idx_t             word;
    logic                  first;
    logic                  last;
    logic                  emit;
    logic                  emit_last;
    logic [BEAT_BYTES-1:0] strb;
    logic [BEAT_IDX_W:0]   beats;
    logic                  crc_active;
    logic                  crc_last;
    beat_bytes_t           crc_bytes;
    logic [LANES-1:0]      lane_mask;
  } planned_beat_t;

  typedef struct packed {
    beat_t            data;
    logic             first;
    logic             last;
    logic [LANES-1:0] lane_mask;
  } decided_t;

  typedef struct packed {
    byte_count_t         data_total;
    byte_count_t         crc_total;
    logic [BEAT_IDX_W:0] beats;
    logic [2:0]          tail_lanes;
  } layout_t;

  function automatic chunk_count_t count_ones(logic [CHUNK_W-1:0] bits);
    logic [7:0][3:0] per_byte;
    for (int b = 0; b < 4; b++) begin
      per_byte[b] = '0;
      for (int i = 0; i < 8; i++) begin
        per_byte[b] = per_byte[b] + 4'(bits[b*8+i]);
      end
    end
    return (chunk_count_t'(per_byte[0]) + chunk_count_t'(per_byte[1])) +
        (chunk_count_t'(per_byte[2]) + chunk_count_t'(per_byte[3]));
  endfunction

  function automatic beat_count_t sum_chunks(chunk_count_t [CHUNKS-1:0] counts);
    beat_count_t [CHUNKS/2-1:0] level1;
    beat_count_t [CHUNKS/4-1:0] level2;
    beat_count_t [CHUNKS/8-1:0] level3;
    for (int i = 0; i < CHUNKS / 2; i++) begin
      level1[i] = beat_count_t'(counts[2*i]) + beat_count_t'(counts[2*i+1]);
    end
    for (int i = 0; i < CHUNKS / 4; i++) begin
      level2[i] = level1[2*i] + level1[2*i+1];
    end
    for (int i = 0; i < CHUNKS / 8; i++) begin
      level3[i] = level2[2*i] + level2[2*i+1];
    end
    return level3[0] + level3[1];
  endfunction

  function automatic corr_t add_saturate(corr_t total, beat_count_t beat_count);
    logic [CORR_W:0] sum;
    sum = {1'b0, total} + (CORR_W + 1)'(beat_count);
    return sum[CORR_W] ? '1 : sum[CORR_W-1:0];
  endfunction

  function automatic layout_t stream_layout(logic [12:0] user_bytes, logic [7:0] meta_bytes,
                                            logic [7:0] nb, z_sel_e z_sel);
    byte_count_t total;
    total                    = byte_count_t'(user_bytes) + byte_count_t'(meta_bytes);
    stream_layout.data_total = total;
    stream_layout.crc_total  = total + byte_count_t'(CRC_BYTES);
    stream_layout.beats      = (BEAT_IDX_W + 1)'((total + byte_count_t'(BEAT_BYTES - 1)) >> 6);
    stream_layout.tail_lanes = 3'(nb << z_sel);
  endfunction

  // The stream layout of every profile and bank is registered from the headers, so the adders stay
  // off the path from the output arbiter. A header changes only in a bank that no job references,
  // and a job in this unit references its own, so the lag of one cycle is never seen.
  layout_t [NUM_PROFILES-1:0][NUM_BANKS-1:0] layouts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layouts <= '0;
    end else begin
      for (int p = 0; p < NUM_PROFILES; p++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          layouts[p][b] <= stream_layout(
              prof_hdr[p][b].hdr0.user_bytes,
              prof_hdr[p][b].hdr0.meta_bytes,
              prof_hdr[p][b].hdr0.nb,
              prof_hdr[p][b].hdr0.z_sel
          );
        end
      end
    end
  end

  layout_t           layout;
  byte_count_t       data_total;
  logic        [2:0] tail_lanes;

  assign layout     = layouts[in_hdr.profile][in_hdr.bank];
  assign data_total = layout.data_total;
  assign tail_lanes = layout.tail_lanes;

  // position in the stream
  beat_idx_t   word;
  byte_count_t data_rem;
  byte_count_t crc_rem;
  logic        first;
  byte_count_t data_left;
  byte_count_t crc_left;

  assign first     = (word == '0);
  assign data_left = first ? data_total : data_rem;
  assign crc_left  = first ? layout.crc_total : crc_rem;

  // what the beat carries
  logic                         emit;
  logic                         emit_last;
  beat_bytes_t                  emit_bytes;
  logic        [BEAT_BYTES-1:0] emit_strb;
  logic        [  BEAT_IDX_W:0] emit_beats;
  logic                         crc_active;
  logic                         crc_last;
  beat_bytes_t                  crc_bytes;
  logic        [     LANES-1:0] lane_mask;

  assign emit       = (data_left != '0) || (first && data_total == '0);
  assign emit_last  = (data_left <= byte_count_t'(BEAT_BYTES));
  assign emit_bytes = emit_last ? beat_bytes_t'(data_left) : beat_bytes_t'(BEAT_BYTES);
  assign emit_beats = layout.beats;
  assign crc_active = (crc_left != '0);
  assign crc_last   = (crc_left <= byte_count_t'(BEAT_BYTES));
  assign crc_bytes  = crc_last ? beat_bytes_t'(crc_left) : beat_bytes_t'(BEAT_BYTES);

  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      emit_strb[b] = (beat_bytes_t'(b) < emit_bytes);
    end
    for (int l = 0; l < LANES; l++) begin
      lane_mask[l] = !in_last || (tail_lanes == '0) || (3'(l) < tail_lanes);
    end
  end

  // plan of the beat, registered so the read request leaves from flops
  logic          in_fire;
  planned_beat_t plan;
  logic          planned_valid;
  logic          planned_ready;
  planned_beat_t planned;
  logic          skid_ready;

  assign in_fire = in_valid && in_ready;

  // in_ready is a flop that follows the skid buffer's spare entry a cycle ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready <= 1'b0;
    end else begin
      in_ready <= !(planned_valid && !planned_ready && (in_fire || !skid_ready));
    end
  end

  always_comb begin
    plan.data       = in_data;
    plan.hdr        = in_hdr;
    plan.word       = word;
    plan.first      = first;
    plan.last       = in_last;
    plan.emit       = emit;
    plan.emit_last  = emit_last;
    plan.strb       = emit_strb;
    plan.beats      = emit_beats;
    plan.crc_active = crc_active;
    plan.crc_last   = crc_last;
    plan.crc_bytes  = crc_bytes;
    plan.lane_mask  = lane_mask;
  end

  kyl_skid #(
      .T(planned_beat_t)
  ) u_plan_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_fire),
      .in_ready (skid_ready),
      .in_data  (plan),
      .out_valid(planned_valid),
      .out_ready(planned_ready),
      .out_data (planned)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word     <= '0;
      data_rem <= '0;
      crc_rem  <= '0;
    end else if (in_fire) begin
      word     <= in_last ? '0 : word + 1'b1;
      data_rem <= emit_last ? '0 : data_left - byte_count_t'(BEAT_BYTES);
      crc_rem  <= crc_last ? '0 : crc_left - byte_count_t'(BEAT_BYTES);
    end
  end

  // credits for the output and check queues and the reads in flight
  logic                   issue;
  logic                   go;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic                   out_space;
  logic [     OWED_W-1:0] checks_owed;
  logic                   check_space;
  logic                   s1_push;
  logic [     READ_W-1:0] reads_open;
  logic                   read_space;

  assign out_space = (OUT_LEVEL_W'(out_level) + OUT_LEVEL_W'(s1_push)) < OUT_LEVEL_W'(OUT_DEPTH);
  assign check_space = (checks_owed < OWED_W'(CHECK_DEPTH));
  assign read_space = (reads_open != READ_W'(READ_DEPTH));
  assign go = (!planned.emit || out_space) && (!planned.last || check_space) && read_space;

  // a beat issues with the read of its word
  assign sb_req_valid = planned_valid && go;
  assign planned_ready = sb_req_ready && go;
  assign issue = planned_valid && planned_ready;

  always_comb begin
    sb_req       = '0;
    sb_req.write = 1'b0;
    sb_req.slot  = planned.hdr.slot;
    sb_req.word  = planned.word;
  end

  // stage 1
  logic                          s1_valid;
  logic                          s1_first;
  logic                          s1_last;
  beat_t                         s1_data;
  kyl_dec_hdr_t                  s1_hdr;
  logic                          s1_emit;
  logic                          s1_emit_last;
  logic         [BEAT_BYTES-1:0] s1_strb;
  logic         [  BEAT_IDX_W:0] s1_beats;
  logic                          s1_crc_active;
  logic                          s1_crc_last;
  beat_bytes_t                   s1_crc_bytes;
  logic         [     LANES-1:0] s1_lane_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_first      <= planned.first;
      s1_last       <= planned.last;
      s1_data       <= planned.data;
      s1_hdr        <= planned.hdr;
      s1_emit       <= planned.emit;
      s1_emit_last  <= planned.emit_last;
      s1_strb       <= planned.strb;
      s1_beats      <= planned.beats;
      s1_crc_active <= planned.crc_active;
      s1_crc_last   <= planned.crc_last;
      s1_crc_bytes  <= planned.crc_bytes;
      s1_lane_mask  <= planned.lane_mask;
    end
  end

  assign s1_push = s1_valid && s1_emit;

  // output queue
  logic      out_push_ready;
  out_beat_t out_push_data;
  logic      out_pop_valid;
  logic      out_pop_ready;
  out_beat_t out_head;

  always_comb begin
    out_push_data.data  = s1_data;
    out_push_data.strb  = s1_strb;
    out_push_data.last  = s1_emit_last;
    out_push_data.beats = s1_beats;
    out_push_data.hdr   = s1_hdr;
  end

  kyl_fifo #(
      .T    (out_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s1_push),
      .push_ready(out_push_ready),
      .push_data (out_push_data),
      .pop_valid (out_pop_valid),
      .pop_ready (out_pop_ready),
      .pop_data  (out_head),
      .level     (out_level)
  );

  // crc over user data, metadata and the stored crc
  logic crc_valid;
  logic crc_match;

  kyl_crc32 u_crc32 (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (s1_valid && s1_crc_active),
      .beat_data   (s1_data),
      .beat_bytes  (s1_crc_bytes),
      .beat_first  (s1_first),
      .beat_last   (s1_crc_last),
      .result_valid(crc_valid),
      .result_match(crc_match)
  );

  // decisions wait for the read data, which comes back in read order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + READ_W'(issue) - READ_W'(sb_rsp_valid);
    end
  end

  decided_t              decided_push;
  logic                  decided_push_ready;
  logic                  decided_valid;
  decided_t              decided;
  logic     [READ_W-1:0] decided_level;

  always_comb begin
    decided_push.data      = s1_data;
    decided_push.first     = s1_first;
    decided_push.last      = s1_last;
    decided_push.lane_mask = s1_lane_mask;
  end

  kyl_fifo #(
      .T    (decided_t),
      .DEPTH(READ_DEPTH)
  ) u_decided_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s1_valid),
      .push_ready(decided_push_ready),
      .push_data (decided_push),
      .pop_valid (decided_valid),
      .pop_ready (sb_rsp_valid),
      .pop_data  (decided),
      .level     (decided_level)
  );

  // stage 3, decisions against the sense-0 read
  beat_t bits_0to1;
  beat_t bits_1to0;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      bits_0to1[l*LANE_W+:LANE_W] = decided.data[l*LANE_W+:LANE_W] &
          ~sb_rsp_data[l*LANE_W+:LANE_W] & {LANE_W{decided.lane_mask[l]}};
      bits_1to0[l*LANE_W+:LANE_W] = ~decided.data[l*LANE_W+:LANE_W] &
          sb_rsp_data[l*LANE_W+:LANE_W] & {LANE_W{decided.lane_mask[l]}};
    end
  end

  // stage 4, counts per chunk
  logic                      s4_valid;
  logic                      s4_first;
  logic                      s4_last;
  chunk_count_t [CHUNKS-1:0] s4_count_0to1;
  chunk_count_t [CHUNKS-1:0] s4_count_1to0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= sb_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_first <= decided.first;
    s4_last  <= decided.last;
    for (int c = 0; c < CHUNKS; c++) begin
      s4_count_0to1[c] <= count_ones(bits_0to1[c*CHUNK_W+:CHUNK_W]);
      s4_count_1to0[c] <= count_ones(bits_1to0[c*CHUNK_W+:CHUNK_W]);
    end
  end

  // stage 5, counts per beat
  logic        s5_valid;
  logic        s5_first;
  logic        s5_last;
  beat_count_t s5_count_0to1;
  beat_count_t s5_count_1to0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_first      <= s4_first;
    s5_last       <= s4_last;
    s5_count_0to1 <= sum_chunks(s4_count_0to1);
    s5_count_1to0 <= sum_chunks(s4_count_1to0);
  end

  // stage 6, totals of the stream
  logic  s6_done;
  corr_t total_0to1;
  corr_t total_1to0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_done    <= 1'b0;
      total_0to1 <= '0;
      total_1to0 <= '0;
    end else begin
      s6_done <= s5_valid && s5_last;
      if (s5_valid) begin
        total_0to1 <= add_saturate(s5_first ? '0 : total_0to1, s5_count_0to1);
        total_1to0 <= add_saturate(s5_first ? '0 : total_1to0, s5_count_1to0);
      end
    end
  end

  // stage 7, joins the crc result
  logic       s7_done;
  corr_t      s7_0to1;
  corr_t      s7_1to0;
  kyl_check_t check_push_data;
  logic       check_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_done <= 1'b0;
    end else begin
      s7_done <= s6_done;
    end
  end

  always_ff @(posedge clk) begin
    s7_0to1 <= total_0to1;
    s7_1to0 <= total_1to0;
  end

  // A read that waits lets the counts of a stream end after the crc of the next one, so the crc
  // results wait in a queue of their own. A stream's crc never comes after its counts.
  logic              crc_push;
  logic              crc_push_ready;
  logic              crc_pop;
  logic              crc_queued_valid;
  logic              crc_queued_match;
  logic [OWED_W-1:0] crc_level;

  assign crc_push = crc_valid && !(s7_done && !crc_queued_valid);
  assign crc_pop  = s7_done && crc_queued_valid;

  kyl_fifo #(
      .T    (logic),
      .DEPTH(CHECK_DEPTH)
  ) u_crc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(crc_push),
      .push_ready(crc_push_ready),
      .push_data (crc_match),
      .pop_valid (crc_queued_valid),
      .pop_ready (crc_pop),
      .pop_data  (crc_queued_match),
      .level     (crc_level)
  );

  always_comb begin
    check_push_data.crc_ok    = crc_queued_valid ? crc_queued_match : crc_match;
    check_push_data.corr_0to1 = s7_0to1;
    check_push_data.corr_1to0 = s7_1to0;
  end

  logic [OWED_W-1:0] check_level;

  kyl_fifo #(
      .T    (kyl_check_t),
      .DEPTH(CHECK_DEPTH)
  ) u_check_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s7_done),
      .push_ready(check_push_ready),
      .push_data (check_push_data),
      .pop_valid (check_valid),
      .pop_ready (check_ready),
      .pop_data  (check_data),
      .level     (check_level)
  );

  // data beats, with the check of each stream on its own queue
  assign wr_valid      = out_pop_valid;
  assign out_pop_ready = wr_valid && wr_ready;
  assign wr_data       = out_head.data;
  assign wr_strb       = out_head.strb;
  assign wr_last       = out_head.last;
  assign wr_beats      = out_head.beats;
  assign wr_hdr        = out_head.hdr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_owed <= '0;
    end else if ((issue && planned.last) != (check_valid && check_ready)) begin
      checks_owed <= (issue && planned.last) ? checks_owed + 1'b1 : checks_owed - 1'b1;
    end
  end

  // read only by the assertions
  logic unused_checks;

  assign unused_checks = ^{out_push_ready, check_push_ready, check_level, decided_push_ready,
      decided_level, crc_push_ready, crc_level};

`ifndef SYNTHESIS
  // input stream
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("kyl_post_check: in_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(
      {in_data, in_last, in_hdr}
  ))
  else $error("kyl_post_check: input beat changed while waiting");
  kyl_prof_hdr0_t profile;

  assign profile = prof_hdr[in_hdr.profile][in_hdr.bank].hdr0;

  a_layout_current :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> layout == stream_layout(
      profile.user_bytes, profile.meta_bytes, profile.nb, profile.z_sel
  ))
  else $error("kyl_post_check: registered stream layout differs from the profile header");
  assert property (@(posedge clk) disable iff (!rst_n)
    in_fire |-> in_last == ({1'b0, word} == beats_of(
      profile
  ) - 1'b1))
  else $error("kyl_post_check: stream length differs from the profile's word count");
  kyl_dec_hdr_t stream_hdr;

  always_ff @(posedge clk) begin
    if (in_fire) begin
      stream_hdr <= in_hdr;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_fire && !first |-> in_hdr == stream_hdr)
  else $error("kyl_post_check: header changed inside a stream");

  // sense buffer port
  assert property (@(posedge clk) disable iff (!rst_n)
    sb_req_valid && !sb_req_ready |=> sb_req_valid && $stable(
      sb_req
  ))
  else $error("kyl_post_check: sense request changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) sb_rsp_valid |-> decided_valid)
  else $error("kyl_post_check: read data without a decision waiting for it");
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> decided_push_ready)
  else $error("kyl_post_check: decision queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= READ_W'(READ_DEPTH))
  else $error("kyl_post_check: more reads in flight than decisions can wait");
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> skid_ready)
  else $error("kyl_post_check: in_ready high while the skid buffer is full");

  // queues never overflow
  assert property (@(posedge clk) disable iff (!rst_n) s1_push |-> out_push_ready)
  else $error("kyl_post_check: output queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) s7_done |-> check_push_ready)
  else $error("kyl_post_check: check queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) checks_owed <= OWED_W'(CHECK_DEPTH))
  else $error("kyl_post_check: check credit out of range");
  assert property (@(posedge clk) disable iff (!rst_n) check_level <= checks_owed)
  else $error("kyl_post_check: more checks queued than streams owed");

  // every stream has its crc result by the time its counts are done
  assert property (@(posedge clk) disable iff (!rst_n) s7_done |-> crc_valid || crc_queued_valid)
  else $error("kyl_post_check: counts done before the crc");
  assert property (@(posedge clk) disable iff (!rst_n) crc_push |-> crc_push_ready)
  else $error("kyl_post_check: crc queue overflow");

  // output to the dma
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=> wr_valid)
  else $error("kyl_post_check: wr_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=> $stable(
      {wr_data, wr_strb, wr_last, wr_beats, wr_hdr}
  ))
  else $error("kyl_post_check: output beat changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_last |-> &wr_strb)
  else $error("kyl_post_check: partial beat before the last");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, sb_req_ready, wr_ready, check_ready}
  ))
  else $error("kyl_post_check: unknown handshake input");
`endif

endmodule
