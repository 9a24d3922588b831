module kyl_soft_core
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
#(
    parameter int unsigned CORE_ID = 6
) (
    input logic clk,
    input logic rst_n,

    // channel LLRs from the LLR generator, one block column a cycle
    input  logic                                  load_valid,
    output logic                                  load_ready,
    input  logic           [CTX_W-1:0]            load_ctx,
    input  logic           [COL_W-1:0]            load_column,
    input  logic           [LANES-1:0][LLR_W-1:0] load_llr,
    input  logic                                  load_last,
    input  kyl_soft_load_t                        load_desc,

    // invalidation of a context that does not run
    input logic             cancel_valid,
    input logic [CTX_W-1:0] cancel_ctx,

    // schedule cache fill, one request line per context
    output logic           [CONTEXTS-1:0] fill_req_valid,
    input  logic           [CONTEXTS-1:0] fill_req_ready,
    output kyl_fill_req_t  [CONTEXTS-1:0] fill_req,
    input  logic                          fill_word_valid,
    input  kyl_fill_word_t                fill_word,

    // commit of a profile bank
    input logic      commit_valid,
    input prof_idx_t commit_profile,
    input logic      commit_bank,

    // scheduler control
    input logic             switch_valid,
    input logic [CTX_W-1:0] switch_ctx,
    input logic             yield_valid,
    input logic [CTX_W-1:0] yield_ctx,

    // status
    output ctx_state_e [CONTEXTS-1:0] ctx_state,
    output job_id_t    [CONTEXTS-1:0] ctx_job,
    output logic       [CONTEXTS-1:0] ctx_host,
    output logic                      iteration_done,
    output logic                      iteration_host,
    output logic                      idle,

    // failed decodes and jobs handed back
    output logic             result_valid,
    input  logic             result_ready,
    output kyl_dec_result_t  result,
    output logic             return_valid,
    input  logic             return_ready,
    output kyl_soft_return_t return_data,

    // decisions of a successful decode
    output logic         out_valid,
    input  logic         out_ready,
    output beat_t        out_data,
    output logic         out_last,
    output kyl_dec_hdr_t out_hdr
);

  // load
  logic                                         load_fire;
  logic                                         load_claim;
  logic                                         load_open;
  logic           [   CONTEXTS-1:0]             ctx_free;

  // schedule caches
  logic           [   CONTEXTS-1:0]             cache_idle;
  logic           [   CONTEXTS-1:0]             cache_complete;
  kyl_prof_hdr_t  [   CONTEXTS-1:0]             cache_header;
  list_word_t     [   CONTEXTS-1:0]             cache_first_word;
  list_word_t     [   CONTEXTS-1:0]             cache_second_word;
  logic                                         list_read;
  logic           [      CTX_W-1:0]             list_read_ctx;
  logic           [LIST_ADDR_W-1:0]             list_read_address;
  list_word_t                                   list_word;

  // contexts and passes
  kyl_soft_load_t [   CONTEXTS-1:0]             ctx_desc;
  logic           [   CONTEXTS-1:0][ITER_W-1:0] ctx_iterations;
  stamp_t         [   CONTEXTS-1:0]             ctx_suspended;
  logic                                         start;
  logic           [      CTX_W-1:0]             start_ctx;
  pass_e                                        start_kind;
  logic           [      CTX_W-1:0]             pass_ctx;
  pass_e                                        pass_kind;
  logic                                         pass_zero_messages;
  z_sel_e                                       pass_z;
  logic           [            2:0]             pass_offset;
  logic                                         pass_bank;
  logic                                         pass_busy;

  // issue
  logic                                         issue_active;
  logic                                         issue_valid;
  circ_t                                        issue_circ;
  logic                                         issue_first;
  logic                                         issue_last;
  logic           [    LAYER_W-1:0]             issue_layer;

  // memories
  post_vec_t                                    post_data;
  lane_vec_t                                    kept_data;
  lane_vec_t                                    sign_data;
  record_t                                      record_data;

  // check stage
  logic                                         qbuf_push_next;
  qbuf_data_t                                   qbuf_push_data;
  circ_t                                        qbuf_push_circ;
  logic                                         layer_done_next;
  logic                                         layer_done;
  logic           [      POS_W-1:0]             layer_degree;
  record_t                                      layer_record;
  lane_vec_t                                    layer_signs;
  logic                                         record_write;
  logic           [    LAYER_W-1:0]             record_layer;
  logic                                         kept_fail;
  logic           [      SYN_W-1:0]             pass_weight;
  logic                                         check_busy;

  // update stage
  logic                                         qbuf_pop_next;
  qbuf_data_t                                   qbuf_pop_data;
  circ_t                                        qbuf_pop_circ;
  logic                                         sign_write;
  logic           [    INDEX_W-1:0]             sign_write_index;
  lane_vec_t                                    sign_write_data;
  logic                                         post_write_next;
  logic           [      COL_W-1:0]             post_write_next_column;
  logic                                         post_write;
  logic           [      COL_W-1:0]             post_write_column;
  post_vec_t                                    post_write_data;
  logic                                         update_busy;

  // output
  logic                                         unload_start;
  logic           [      CTX_W-1:0]             unload_start_ctx;
  logic                                         unload_busy;
  logic           [      CTX_W-1:0]             unload_ctx;
  logic                                         unload_bank;
  logic                                         unload_done;
  logic                                         x_read;
  logic           [   X_ADDR_W-1:0]             x_pair;
  logic           [    X_BANKS-1:0][ LANES-1:0] x_data;
  logic                                         unused_desc;

  // a load opens into a free context whose cache has no fill outstanding
  assign load_open  = (ctx_state[load_ctx] == CTX_FREE) && cache_idle[load_ctx];
  assign load_fire  = load_valid && load_ready;
  assign load_claim = load_fire && (ctx_state[load_ctx] == CTX_FREE);

  // The ready flop answers for the context of the cycle before, which the generator holds from the
  // cycle before a load's first column. Only the last column and a cancel close a context to
  // loads, so both drop it at once, and a context that becomes free opens a cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ready <= 1'b0;
    end else begin
      load_ready <= ((ctx_state[load_ctx] == CTX_LOADING) || load_open) &&
          !(load_fire && load_last) && !(cancel_valid && (cancel_ctx == load_ctx));
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_free
    assign ctx_free[c] = (ctx_state[c] == CTX_FREE);
  end

  kyl_soft_cache #(
      .CORE_ID(CORE_ID)
  ) u_cache (
      .clk            (clk),
      .rst_n          (rst_n),
      .claim          (load_claim),
      .claim_ctx      (load_ctx),
      .claim_profile  (load_desc.profile),
      .claim_bank     (load_desc.bank),
      .claim_gen      (load_desc.gen),
      .claim_host     (load_desc.host),
      .ctx_free       (ctx_free),
      .fill_req_valid (fill_req_valid),
      .fill_req_ready (fill_req_ready),
      .fill_req       (fill_req),
      .fill_word_valid(fill_word_valid),
      .fill_word      (fill_word),
      .commit_valid   (commit_valid),
      .commit_profile (commit_profile),
      .commit_bank    (commit_bank),
      .idle           (cache_idle),
      .complete       (cache_complete),
      .header         (cache_header),
      .head_first     (cache_first_word),
      .head_second    (cache_second_word),
      .read           (list_read),
      .read_ctx       (list_read_ctx),
      .read_address   (list_read_address),
      .read_word      (list_word)
  );

  kyl_soft_ctx #(
      .CORE_ID(CORE_ID)
  ) u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_fire         (load_fire),
      .load_ctx          (load_ctx),
      .load_last         (load_last),
      .load_desc         (load_desc),
      .cancel_valid      (cancel_valid),
      .cancel_ctx        (cancel_ctx),
      .switch_valid      (switch_valid),
      .switch_ctx        (switch_ctx),
      .yield_valid       (yield_valid),
      .yield_ctx         (yield_ctx),
      .cache_complete    (cache_complete),
      .cache_header      (cache_header),
      .start             (start),
      .start_ctx         (start_ctx),
      .start_kind        (start_kind),
      .pass_ctx          (pass_ctx),
      .pass_kind         (pass_kind),
      .pass_zero_messages(pass_zero_messages),
      .pass_z            (pass_z),
      .pass_offset       (pass_offset),
      .pass_bank         (pass_bank),
      .pass_busy         (pass_busy),
      .kept_fail         (kept_fail),
      .pass_weight       (pass_weight),
      .unload_start      (unload_start),
      .unload_start_ctx  (unload_start_ctx),
      .unload_busy       (unload_busy),
      .unload_ctx        (unload_ctx),
      .unload_bank       (unload_bank),
      .unload_done       (unload_done),
      .result_valid      (result_valid),
      .result_ready      (result_ready),
      .result            (result),
      .return_valid      (return_valid),
      .return_ready      (return_ready),
      .return_data       (return_data),
      .ctx_state         (ctx_state),
      .ctx_desc          (ctx_desc),
      .ctx_iterations    (ctx_iterations),
      .ctx_suspended     (ctx_suspended),
      .iteration_done    (iteration_done),
      .iteration_host    (iteration_host),
      .idle              (idle)
  );

  assign pass_busy = issue_active || check_busy || update_busy;

  kyl_soft_issue u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .start_kind       (start_kind),
      .start_ctx        (start_ctx),
      .start_count      (cache_header[start_ctx].hdr0.soft_count),
      .start_first_word (cache_first_word[start_ctx]),
      .start_second_word(cache_second_word[start_ctx]),
      .active           (issue_active),
      .list_read        (list_read),
      .list_read_ctx    (list_read_ctx),
      .list_read_address(list_read_address),
      .list_word        (list_word),
      .clear            (post_write),
      .clear_column     (post_write_column),
      .issue_valid      (issue_valid),
      .issue_circ       (issue_circ),
      .issue_first      (issue_first),
      .issue_last       (issue_last),
      .issue_layer      (issue_layer)
  );

  kyl_soft_post u_post (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_write        (load_fire),
      .load_ctx          (load_ctx),
      .load_column       (load_column),
      .load_llr          (load_llr),
      .update_write_next (post_write_next),
      .update_column_next(post_write_next_column),
      .update_ctx        (pass_ctx),
      .update_bank       (!pass_bank),
      .update_post       (post_write_data),
      .read_open         (issue_active),
      .read              (issue_valid),
      .read_ctx          (pass_ctx),
      .read_bank         (pass_bank),
      .read_column       (issue_circ.column),
      .read_data         (post_data),
      .read_kept         (kept_data),
      .unload_read       (x_read),
      .unload_ctx        (unload_ctx),
      .unload_bank       (unload_bank),
      .unload_pair       (x_pair),
      .unload_data       (x_data)
  );

  // Edge signs and layer records, the context in the top address bit. Both are read whenever the
  // issue stage holds an entry, which keeps the scoreboard lookup off their read enables. A held
  // entry's edge and layer record are written only after it has issued, so no such read meets a
  // write of its address.
  kyl_ram_2p #(
      .WIDTH(LANES),
      .DEPTH(SIGN_DEPTH)
  ) u_signs (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (sign_write),
      .write_address({pass_ctx, sign_write_index}),
      .write_data   (sign_write_data),
      .read_enable  (issue_active),
      .read_address ({pass_ctx, issue_circ.index}),
      .read_data    (sign_data)
  );

  kyl_ram_2p #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (record_write),
      .write_address({pass_ctx, record_layer}),
      .write_data   (layer_record),
      .read_enable  (issue_active && issue_first),
      .read_address ({pass_ctx, issue_layer}),
      .read_data    (record_data)
  );

  kyl_soft_check u_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .pass_kind         (pass_kind),
      .pass_zero_messages(pass_zero_messages),
      .pass_z            (pass_z),
      .pass_offset       (pass_offset),
      .pass_start        (start),
      .issue_valid       (issue_valid),
      .issue_circ        (issue_circ),
      .issue_first       (issue_first),
      .issue_last        (issue_last),
      .issue_layer       (issue_layer),
      .post_data         (post_data),
      .kept_data         (kept_data),
      .sign_data         (sign_data),
      .record_data       (record_data),
      .qbuf_push_next    (qbuf_push_next),
      .qbuf_data         (qbuf_push_data),
      .qbuf_circ         (qbuf_push_circ),
      .layer_done_next   (layer_done_next),
      .layer_done        (layer_done),
      .layer_degree      (layer_degree),
      .layer_record      (layer_record),
      .layer_signs       (layer_signs),
      .record_write      (record_write),
      .record_layer      (record_layer),
      .kept_fail         (kept_fail),
      .weight            (pass_weight),
      .busy              (check_busy)
  );

  kyl_soft_qbuf u_qbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .push_next(qbuf_push_next),
      .push_data(qbuf_push_data),
      .push_circ(qbuf_push_circ),
      .pop_next (qbuf_pop_next),
      .pop_data (qbuf_pop_data),
      .pop_circ (qbuf_pop_circ)
  );

  kyl_soft_update u_update (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pass_z                (pass_z),
      .layer_done_next       (layer_done_next),
      .layer_done            (layer_done),
      .layer_degree          (layer_degree),
      .layer_record          (layer_record),
      .layer_signs           (layer_signs),
      .qbuf_pop_next         (qbuf_pop_next),
      .qbuf_data             (qbuf_pop_data),
      .qbuf_circ             (qbuf_pop_circ),
      .sign_write            (sign_write),
      .sign_write_index      (sign_write_index),
      .sign_write_data       (sign_write_data),
      .post_write_next       (post_write_next),
      .post_write_next_column(post_write_next_column),
      .post_write            (post_write),
      .post_write_column     (post_write_column),
      .post_write_data       (post_write_data),
      .busy                  (update_busy)
  );

  // decisions of a successful decode
  kyl_soft_unload u_unload (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (unload_start),
      .start_ctx    (unload_start_ctx),
      .start_z      (cache_header[unload_start_ctx].hdr0.z_sel),
      .start_columns(cache_header[unload_start_ctx].hdr0.nb),
      .busy         (unload_busy),
      .ctx          (unload_ctx),
      .x_read       (x_read),
      .x_pair       (x_pair),
      .x_data       (x_data),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (out_data),
      .out_last     (out_last)
  );

  assign unload_done        = out_valid && out_ready && out_last;

  assign out_hdr.job        = ctx_desc[unload_ctx].job;
  assign out_hdr.core       = CORE_W'(CORE_ID);
  assign out_hdr.slot       = ctx_desc[unload_ctx].slot;
  assign out_hdr.profile    = ctx_desc[unload_ctx].profile;
  assign out_hdr.bank       = ctx_desc[unload_ctx].bank;
  assign out_hdr.step       = ctx_desc[unload_ctx].step;
  assign out_hdr.decoder    = DECODER_SOFT;
  assign out_hdr.iterations = ctx_iterations[unload_ctx];
  assign out_hdr.suspended  = ctx_suspended[unload_ctx];
  assign out_hdr.buf_addr   = ctx_desc[unload_ctx].buf_addr;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_status
    assign ctx_job[c]  = ctx_desc[c].job;
    assign ctx_host[c] = ctx_desc[c].host;
  end

  assign unused_desc = ^{ctx_desc[0].gen, ctx_desc[1].gen, ctx_desc[0].iter_budget,
                         ctx_desc[1].iter_budget};

`ifndef SYNTHESIS
  // load
  assert property (@(posedge clk) disable iff (!rst_n)
    load_fire |-> (ctx_state[load_ctx] == CTX_LOADING) || load_open)
  else $error("kyl_soft_core: column taken into context %0d, which cannot load", load_ctx);
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> $stable(load_ctx))
  else $error("kyl_soft_core: load_ctx changed in a cycle with load_valid");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid && !load_ready |=> load_valid)
  else $error("kyl_soft_core: load_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid && !load_ready |=> $stable(
      {load_ctx, load_column, load_last}
  ))
  else $error("kyl_soft_core: load beat changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) load_claim |-> (load_column == '0))
  else $error("kyl_soft_core: load into context %0d began at column %0d", load_ctx, load_column);
  assert property (@(posedge clk) disable iff (!rst_n)
    load_fire && !load_claim |-> (load_desc == ctx_desc[load_ctx]))
  else $error("kyl_soft_core: load descriptor changed inside a load");
  assert property (@(posedge clk) disable iff (!rst_n) load_fire |-> (load_column < COL_W'(MAX_NB)))
  else $error("kyl_soft_core: load column %0d beyond %0d", load_column, MAX_NB);

  // passes
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> cache_complete[start_ctx] && !issue_active)
  else $error("kyl_soft_core: pass started before the last one issued, or without a cache");
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (cache_header[start_ctx].hdr0.nb != '0) &&
      (cache_header[start_ctx].hdr0.nb <= COL_W'(MAX_NB)))
  else $error("kyl_soft_core: nb outside 1 to %0d", MAX_NB);

  // write-backs in flight per column, kept apart from the scoreboard: those of the layers before
  // the one being read, and those issued since the last layer opened
  localparam int unsigned FLIGHT_W = QBUF_ADDR_W + 1;

  logic [COLUMN_SLOTS-1:0][FLIGHT_W-1:0] flight_earlier;
  logic [COLUMN_SLOTS-1:0][FLIGHT_W-1:0] flight_current;
  logic                                  decode_read;

  assign decode_read = issue_valid && (pass_kind == PASS_DECODE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_earlier <= '0;
      flight_current <= '0;
    end else begin
      for (int column = 0; column < COLUMN_SLOTS; column++) begin
        logic [FLIGHT_W-1:0] earlier;
        logic [FLIGHT_W-1:0] current;
        earlier = flight_earlier[column];
        current = flight_current[column];
        if (issue_valid && issue_first) begin
          earlier = earlier + current;
          current = '0;
        end
        if (decode_read && (issue_circ.column == COL_W'(column))) begin
          current = current + 1'b1;
        end
        if (post_write && (post_write_column == COL_W'(column))) begin
          if (earlier != '0) begin
            earlier = earlier - 1'b1;
          end else begin
            current = current - 1'b1;
          end
        end
        flight_earlier[column] <= earlier;
        flight_current[column] <= current;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> (flight_earlier[issue_circ.column] == '0) &&
      (!issue_first || (flight_current[issue_circ.column] == '0)))
  else $error("kyl_soft_core: column %0d read with its write-back pending", issue_circ.column);
  assert property (@(posedge clk) disable iff (!rst_n)
    post_write |-> (flight_earlier[post_write_column] != '0) ||
      (flight_current[post_write_column] != '0))
  else $error("kyl_soft_core: write-back of column %0d that was not read", post_write_column);

  // output
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_hdr
  ))
  else $error("kyl_soft_core: output header changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (ctx_state[unload_ctx] ==
                                                                      CTX_UNLOADING))
  else $error("kyl_soft_core: output from a context that is not unloading");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        load_valid,
        cancel_valid,
        fill_req_ready,
        fill_word_valid,
        commit_valid,
        switch_valid,
        yield_valid,
        result_ready,
        return_ready,
        out_ready
      }
  ))
  else $error("kyl_soft_core: unknown control input");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !$isunknown(
      {load_ctx, load_last, load_column}
  ))
  else $error("kyl_soft_core: unknown load control");

  // cycle bound of a pass to iteration_done: count + layers * (largest degree + 8) + 3
  int pass_cycles;
  int pass_count;
  int pass_layers;
  int pass_largest;
  int pass_bound;
  int issue_degree;
  int ended_cycles;
  int ended_bound;
  logic restarted;

  assign issue_degree = int'(issue_circ.position) + 1;
  assign pass_bound   = pass_count + pass_layers * (pass_largest + 8) + 3;

  // The next pass can start in the cycle the last one drains, a cycle ahead of its
  // iteration_done, so that start keeps the ending pass's figures for the check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_cycles  <= 0;
      pass_count   <= 0;
      pass_layers  <= 0;
      pass_largest <= 0;
      ended_cycles <= 0;
      ended_bound  <= 0;
      restarted    <= 1'b0;
    end else begin
      restarted <= start;
      if (start) begin
        ended_cycles <= pass_cycles + 1;
        ended_bound  <= pass_bound;
        pass_cycles  <= 1;
        pass_count   <= int'(cache_header[start_ctx].hdr0.soft_count);
        pass_layers  <= 0;
        pass_largest <= 0;
      end else begin
        pass_cycles <= pass_cycles + 1;
        if (issue_valid && issue_last) begin
          pass_layers  <= pass_layers + 1;
          pass_largest <= (issue_degree > pass_largest) ? issue_degree : pass_largest;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    iteration_done |-> (restarted ? ended_cycles <= ended_bound : pass_cycles <= pass_bound))
  else
    $error(
        "kyl_soft_core: iteration_done %0d cycles after its pass started, bound %0d",
        $sampled(
            restarted ? ended_cycles : pass_cycles
        ),
        $sampled(
            restarted ? ended_bound : pass_bound
        )
    );
`endif

endmodule
