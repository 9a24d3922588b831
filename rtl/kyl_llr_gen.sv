module kyl_llr_gen
  import kyl_pkg::*;
#(
    parameter type launch_t = kyl_soft_launch_t,
    parameter type return_t = kyl_soft_return_t,
    parameter type sb_req_t = kyl_sb_req_t,
    parameter type load_t   = kyl_soft_load_t
) (
    input logic clk,
    input logic rst_n,

    // launches from the job table
    input  logic    launch_valid,
    output logic    launch_ready,
    input  launch_t launch,

    // cancelled loads and dropped launches back to the job table
    output logic    return_valid,
    input  logic    return_ready,
    output return_t return_data,

    // scheduler
    input  logic                                  cancel_req_valid,
    input  soft_idx_t                             cancel_req_core,
    input  ctx_idx_t                              cancel_req_ctx,
    output logic      [NUM_SOFT-1:0][NUM_CTX-1:0] pending,

    // tables of the profile store
    input kyl_prof_hdr_t [NUM_PROFILES-1:0][NUM_BANKS-1:0]    prof_hdr,
    input kyl_llr_map_t  [   NUM_BANKS-1:0][NUM_LLR_MAPS-1:0] llr_map,

    // sense buffer port
    output logic    sb_req_valid,
    input  logic    sb_req_ready,
    output sb_req_t sb_req,
    input  logic    sb_rsp_valid,
    input  beat_t   sb_rsp_data,

    // load stream to the soft cores
    output logic     [NUM_SOFT-1:0]            load_valid,
    input  logic     [NUM_SOFT-1:0]            load_ready,
    output ctx_idx_t                           load_ctx,
    output logic     [   COL_W-1:0]            load_column,
    output logic     [   MAX_Z-1:0][LLR_W-1:0] load_llr,
    output logic                               load_last,
    output load_t                              load_desc,
    output logic     [NUM_SOFT-1:0]            cancel_valid,
    output ctx_idx_t                           cancel_ctx
);

  localparam int unsigned SENSES = 3;

  // four words a sensing cover the read and a word held for up to eight columns
  localparam int unsigned WORD_DEPTH = 4;
  localparam int unsigned CREDIT_MAX = SENSES * WORD_DEPTH;
  localparam int unsigned CREDIT_W = $clog2(CREDIT_MAX + 1);
  localparam int unsigned WORD_LEVEL_W = $clog2(WORD_DEPTH + 1);

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [1:0] sense_t;

  // queue
  logic                                            start_valid;
  logic                                            start_ready;
  launch_t                                         start_launch;
  logic                                            start;
  logic                                            loading_cancel;
  logic                                            loading_opened;
  logic                                            loading_done;
  logic                                            loading_cancelled;
  kyl_prof_hdr0_t                                  start_hdr;
  logic           [BEAT_IDX_W:0]                   start_words;
  logic                                            unused_start;

  // load settings
  logic                                            load_active;
  logic                                            cancelling;
  logic                                            beat_sent;
  logic                                            opened;
  soft_idx_t                                       load_core;
  logic                                            three_sense;
  slot_t          [  SENSES-1:0]                   load_slots;
  z_sel_e                                          load_z;
  logic           [   COL_W-1:0]                   last_column;
  beat_idx_t                                       last_word;
  kyl_llr_map_t                                    start_map;
  logic           [         1:0][       LLR_W-1:0] one_sense_llr;
  logic           [         7:0][       LLR_W-1:0] three_sense_llr;
  credit_t                                         credit_limit;

  // reads
  logic                                            read_active;
  beat_idx_t                                       read_word;
  sense_t                                          read_sense;
  logic                                            read_held;
  logic                                            read_accept;
  logic                                            read_final;
  sense_t                                          rsp_sense;
  credit_t                                         credit;
  credit_t                                         credit_next;

  // words
  logic           [  SENSES-1:0]                   word_push;
  logic           [  SENSES-1:0]                   word_push_ready;
  logic           [  SENSES-1:0]                   word_valid;
  logic           [  SENSES-1:0]                   word_pop;
  beat_t          [  SENSES-1:0]                   words;
  logic           [  SENSES-1:0][WORD_LEVEL_W-1:0] word_level;
  logic                                            words_ready;
  logic                                            lanes_pop;

  // columns
  logic                                            column_valid;
  logic                                            column_take;
  logic                                            cancel_finish;

  kyl_llr_gen_queue #(
      .launch_t(launch_t),
      .return_t(return_t)
  ) u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .launch_valid     (launch_valid),
      .launch_ready     (launch_ready),
      .launch           (launch),
      .cancel_req_valid (cancel_req_valid),
      .cancel_req_core  (cancel_req_core),
      .cancel_req_ctx   (cancel_req_ctx),
      .start_valid      (start_valid),
      .start_ready      (start_ready),
      .start_launch     (start_launch),
      .loading_cancel   (loading_cancel),
      .loading_opened   (loading_opened),
      .loading_done     (loading_done),
      .loading_cancelled(loading_cancelled),
      .return_valid     (return_valid),
      .return_ready     (return_ready),
      .return_data      (return_data),
      .pending          (pending)
  );

  // load start
  assign start_ready  = !load_active;
  assign start        = start_valid && start_ready;
  assign start_hdr    = prof_hdr[start_launch.profile][start_launch.bank].hdr0;
  assign start_words  = beats_of(start_hdr);
  assign start_map    = llr_map[start_launch.llr_bank][start_launch.llr_map];
  assign unused_start = ^{start_words[BEAT_IDX_W], start_map.reserved};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active <= 1'b0;
      cancelling  <= 1'b0;
      beat_sent   <= 1'b0;
      opened      <= 1'b0;
    end else if (start) begin
      load_active <= 1'b1;
      cancelling  <= 1'b0;
      beat_sent   <= 1'b0;
      opened      <= 1'b0;
    end else if (loading_done || cancel_finish) begin
      load_active <= 1'b0;
      cancelling  <= 1'b0;
    end else begin
      if (load_active && loading_cancel) cancelling <= 1'b1;
      if (column_take) beat_sent <= 1'b1;
      if (words_ready && !loading_cancel) opened <= 1'b1;
    end
  end

  // A load is opened once its column 0 is picked outside a cancel: that column is offered two
  // cycles later and stays offered until taken. A column 0 picked as a cancel begins is flushed
  // from stage A, so a load that is not opened never reaches the core.
  assign loading_opened = opened;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_core       <= '0;
      load_ctx        <= '0;
      three_sense     <= 1'b0;
      load_slots      <= '0;
      load_z          <= Z_256;
      last_column     <= '0;
      last_word       <= '0;
      one_sense_llr   <= '0;
      three_sense_llr <= '0;
      credit_limit    <= '0;
      load_desc       <= '0;
    end else if (start) begin
      load_core <= start_launch.core;
      load_ctx <= start_launch.ctx;
      three_sense <= start_launch.three_sense;
      load_slots <= start_launch.slots;
      load_z <= start_hdr.z_sel;
      last_column <= start_hdr.nb - 1'b1;
      last_word <= BEAT_IDX_W'(start_words - 1'b1);
      one_sense_llr <= start_map.one_sense;
      three_sense_llr <= start_map.three_sense;
      credit_limit <= start_launch.three_sense ? credit_t'(CREDIT_MAX) : credit_t'(WORD_DEPTH);
      load_desc <= '0;
      load_desc.job <= start_launch.job;
      load_desc.slot <= start_launch.slots[0];
      load_desc.profile <= start_launch.profile;
      load_desc.bank <= start_launch.bank;
      load_desc.gen <= start_launch.gen;
      load_desc.step <= start_launch.step;
      load_desc.host <= start_launch.host;
      load_desc.iter_budget <= start_launch.iter_budget;
      load_desc.buf_addr <= start_launch.buf_addr;
    end
  end

  // reads, word by word and sense by sense within a word
  // a read already offered stays until taken, since the sense buffer holds it to that
  assign sb_req_valid = load_active && read_active && (credit < credit_limit) &&
      (!cancelling || read_held);
  assign read_accept = sb_req_valid && sb_req_ready;
  assign read_final = (read_word == last_word) && (!three_sense || (read_sense == sense_t'(2)));

  always_comb begin
    sb_req       = '0;
    sb_req.write = 1'b0;
    case (read_sense)
      sense_t'(1): sb_req.slot = load_slots[1];
      sense_t'(2): sb_req.slot = load_slots[2];
      default:     sb_req.slot = load_slots[0];
    endcase
    sb_req.word = read_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_word   <= '0;
      read_sense  <= '0;
      read_held   <= 1'b0;
    end else begin
      read_held <= sb_req_valid && !sb_req_ready;
      if (start) begin
        read_active <= 1'b1;
        read_word   <= '0;
        read_sense  <= '0;
      end else begin
        // the later if wins, with no else-if, so the equivalence reference has no unknown default
        if (read_accept) begin
          read_active <= !read_final;
          if (!three_sense || (read_sense == sense_t'(2))) begin
            read_word  <= read_word + 1'b1;
            read_sense <= '0;
          end else begin
            read_sense <= read_sense + 1'b1;
          end
        end
        if (cancel_finish) begin
          read_active <= 1'b0;
        end
      end
    end
  end

  // read data comes back in read order, so the sensing of each word follows the same rotation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_sense <= '0;
    end else if (start) begin
      rsp_sense <= '0;
    end else if (sb_rsp_valid) begin
      rsp_sense <= (three_sense && (rsp_sense != sense_t'(2))) ? rsp_sense + 1'b1 : '0;
    end
  end

  // credits, one per read from acceptance until its word is popped
  always_comb begin
    credit_next = credit + credit_t'(read_accept);
    for (int s = 0; s < SENSES; s++) begin
      credit_next = credit_next - credit_t'(word_pop[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= '0;
    end else begin
      credit <= credit_next;
    end
  end

  // one word fifo per sensing
  for (genvar s = 0; s < SENSES; s++) begin : g_words
    assign word_push[s] = sb_rsp_valid && (rsp_sense == sense_t'(s));

    kyl_fifo #(
        .T    (beat_t),
        .DEPTH(WORD_DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(word_push[s]),
        .push_ready(word_push_ready[s]),
        .push_data (sb_rsp_data),
        .pop_valid (word_valid[s]),
        .pop_ready (word_pop[s]),
        .pop_data  (words[s]),
        .level     (word_level[s])
    );

    // a cancel empties every fifo, one word a cycle
    if (s == 0) begin : g_first
      assign word_pop[s] = cancelling ? word_valid[s] : lanes_pop;
    end else begin : g_other
      assign word_pop[s] = cancelling ? word_valid[s] : (lanes_pop && three_sense);
    end
  end

  // Column 0 is picked only while the core's ready flop shows that load_ctx can open, so a load
  // held off by the core's outstanding fill offers nothing and can still be put back.
  assign words_ready = word_valid[0] && (!three_sense || (word_valid[1] && word_valid[2])) &&
      !cancelling && (opened || load_ready[load_core]);

  kyl_llr_gen_lanes u_lanes (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .z_sel          (load_z),
      .last_column    (last_column),
      .three_sense    (three_sense),
      .one_sense_llr  (one_sense_llr),
      .three_sense_llr(three_sense_llr),
      .flush          (cancelling),
      .core           (load_core),
      .word_valid     (words_ready),
      .words          (words),
      .word_pop       (lanes_pop),
      .column_valid   (column_valid),
      .column_offer   (load_valid),
      .column_ready   (load_ready[load_core]),
      .column         (load_column),
      .column_llr     (load_llr),
      .column_last    (load_last)
  );

  // load stream, to the launch's core only
  assign column_take = column_valid && load_ready[load_core];
  assign loading_done = column_take && load_last;

  // a cancel ends once nothing of the load is left in flight, buffered or offered
  assign cancel_finish = cancelling && !loading_done && !sb_req_valid && (credit == '0) &&
      !column_valid;
  assign loading_cancelled = cancel_finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid <= '0;
      cancel_ctx   <= '0;
    end else begin
      cancel_valid <= '0;
      if (cancel_finish) begin
        cancel_valid[load_core] <= beat_sent;
        cancel_ctx              <= load_ctx;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] cancelled;
  logic [CREDIT_W-1:0] words_held;
  logic [CREDIT_W-1:0] reads_in_flight;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // sense buffer port
  a_read_held :
  assert property (sb_req_valid && !sb_req_ready |=> sb_req_valid && $stable(sb_req));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_in_flight <= '0;
    end else begin
      reads_in_flight <= reads_in_flight + credit_t'(read_accept) - credit_t'(sb_rsp_valid);
    end
  end

  a_read_data_of_a_read :
  assert property (sb_rsp_valid |-> reads_in_flight != '0)
  else $error("kyl_llr_gen: read data without a read in flight");

  a_word_room :
  assert property (sb_rsp_valid |-> word_push_ready[rsp_sense])
  else $error("kyl_llr_gen: word fifo full when read data came");

  a_start_no_flight :
  assert property (start |-> reads_in_flight == '0);

  always_comb begin
    words_held = reads_in_flight;
    for (int s = 0; s < SENSES; s++) words_held = words_held + credit_t'(word_level[s]);
  end

  a_credit_limit :
  assert property (credit <= credit_t'(CREDIT_MAX) && (!load_active || credit <= credit_limit))
  else $error("kyl_llr_gen: %0d reads held against a buffer of %0d", credit, credit_limit);

  a_credit_count :
  assert property (credit == words_held)
  else $error("kyl_llr_gen: credit %0d, words in flight or buffered %0d", credit, words_held);

  a_idle_empty :
  assert property (!load_active |-> (credit == '0) && !column_valid && !sb_req_valid);

  a_start_header :
  assert property (start |-> (start_hdr.nb != '0) && (start_words != '0) &&
                   (start_words <= (BEAT_IDX_W + 1)'(SLOT_BEATS)));

  a_reads_done_at_end :
  assert property (loading_done |-> !read_active && (credit == '0));

  // load stream
  a_load_held :
  assert property ((load_valid != '0) && !column_take |=> (load_valid == $past(
      load_valid
  )) && $stable(
      {load_ctx, load_column, load_llr, load_last, load_desc}
  ));

  a_one_core :
  assert property ($onehot0(load_valid));

  a_desc_held :
  assert property (load_active && !start |=> $stable({load_desc, load_ctx, load_core}));

  a_cancel_one_core :
  assert property ($onehot0(cancel_valid));

  a_cancel_after_beat :
  assert property ((cancel_valid != '0) |-> $past(beat_sent));

  // a load cancelled before it was opened sends no column, so a put-back reaches no core
  a_unopened_cancel_no_column :
  assert property (cancelling && !opened |-> (load_valid == '0))
  else $error("kyl_llr_gen: column offered by a load cancelled before it opened");

  a_opened_is_sent :
  assert property (cancel_finish |-> (beat_sent == opened))
  else $error("kyl_llr_gen: cancel ends with beat_sent %0b, opened %0b", beat_sent, opened);

  // a cancelled context takes no beat until a new launch for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled <= '0;
    end else begin
      for (int c = 0; c < NUM_SOFT; c++) begin
        if (cancel_valid[c]) cancelled[c][cancel_ctx] <= 1'b1;
      end
      if (launch_valid && launch_ready) cancelled[launch.core][launch.ctx] <= 1'b0;
    end
  end

  a_no_beat_after_cancel :
  assert property ((load_valid != '0) |-> !cancelled[load_core][load_ctx])
  else $error("kyl_llr_gen: beat to core %0d context %0d after its cancel", load_core, load_ctx);

  a_no_unknown_input :
  assert property (!$isunknown({sb_req_ready, sb_rsp_valid, load_ready, cancel_req_valid}));
`endif

endmodule
