module kyl_soft_ctx
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
#(
    parameter int unsigned CORE_ID = 6
) (
    input logic clk,
    input logic rst_n,

    // load beats
    input logic                       load_fire,
    input logic           [CTX_W-1:0] load_ctx,
    input logic                       load_last,
    input kyl_soft_load_t             load_desc,

    // control
    input logic             cancel_valid,
    input logic [CTX_W-1:0] cancel_ctx,
    input logic             switch_valid,
    input logic [CTX_W-1:0] switch_ctx,
    input logic             yield_valid,
    input logic [CTX_W-1:0] yield_ctx,

    // schedule caches
    input logic          [CONTEXTS-1:0] cache_complete,
    input kyl_prof_hdr_t [CONTEXTS-1:0] cache_header,

    // passes
    output logic               start,
    output logic   [CTX_W-1:0] start_ctx,
    output pass_e              start_kind,
    output logic   [CTX_W-1:0] pass_ctx,
    output pass_e              pass_kind,
    output logic               pass_zero_messages,
    output z_sel_e             pass_z,
    output logic   [      2:0] pass_offset,
    output logic               pass_bank,
    input  logic               pass_busy,
    input  logic               kept_fail,
    input  logic   [SYN_W-1:0] pass_weight,

    // output stream
    output logic             unload_start,
    output logic [CTX_W-1:0] unload_start_ctx,
    input  logic             unload_busy,
    input  logic [CTX_W-1:0] unload_ctx,
    output logic             unload_bank,
    input  logic             unload_done,

    // failed decodes and returned jobs
    output logic             result_valid,
    input  logic             result_ready,
    output kyl_dec_result_t  result,
    output logic             return_valid,
    input  logic             return_ready,
    output kyl_soft_return_t return_data,

    // status
    output ctx_state_e     [CONTEXTS-1:0]             ctx_state,
    output kyl_soft_load_t [CONTEXTS-1:0]             ctx_desc,
    output logic           [CONTEXTS-1:0][ITER_W-1:0] ctx_iterations,
    output stamp_t         [CONTEXTS-1:0]             ctx_suspended,
    output logic                                      iteration_done,
    output logic                                      iteration_host,
    output logic                                      idle
);

  localparam logic [ITER_W-1:0] ITER_MAX = '1;
  localparam stamp_t SUSPENDED_MAX = '1;

  typedef enum logic [1:0] {
    FINISH_OUTPUT,
    FINISH_RESULT,
    FINISH_RETURN
  } finish_e;

  finish_e [CONTEXTS-1:0]            finish;
  pass_e   [CONTEXTS-1:0]            next_kind;
  logic    [CONTEXTS-1:0]            yield_pending;
  logic    [CONTEXTS-1:0]            out_started;
  logic    [CONTEXTS-1:0][SYN_W-1:0] ctx_weight;
  logic    [CONTEXTS-1:0]            word_bank;

  logic                              running;
  logic                              pipe_busy;
  logic                              kept_dirty;
  logic                              switch_pending;
  logic    [   CTX_W-1:0]            switch_target;
  logic                              switch_live;
  logic                              switch_placed;
  logic    [   CTX_W-1:0]            result_ctx;
  logic    [   CTX_W-1:0]            return_ctx;
  logic    [   CTX_W-1:0]            first_loaded;
  logic                              hosts_queued;

  // per-context events
  logic    [CONTEXTS-1:0]            holds_job;
  logic    [CONTEXTS-1:0]            waiting;
  logic    [CONTEXTS-1:0]            load_first;
  logic    [CONTEXTS-1:0]            load_end;
  logic    [CONTEXTS-1:0]            cancel_now;
  logic    [CONTEXTS-1:0]            yield_now;
  logic    [CONTEXTS-1:0]            startable;
  logic    [CONTEXTS-1:0]            may_start;
  logic    [CONTEXTS-1:0]            start_here;
  logic    [CONTEXTS-1:0]            unloading;

  // end of the running pass
  logic                              pass_end;
  logic                              decode;
  logic    [  ITER_W-1:0]            iterations_next;
  logic                              stays;
  logic                              keeps_running;
  finish_e                           end_finish;
  logic                              end_finishes;
  logic                              end_suspends;
  pass_e                             end_next_kind;
  logic                              core_free;
  logic                              pick_valid;
  logic    [   CTX_W-1:0]            pick;
  logic                              start_bank;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_events
    assign holds_job[c] = (ctx_state[c] == CTX_LOADING) || (ctx_state[c] == CTX_LOADED) ||
        (ctx_state[c] == CTX_SUSPENDED);
    assign waiting[c] = (ctx_state[c] == CTX_LOADED) || (ctx_state[c] == CTX_SUSPENDED);
    assign load_first[c] = load_fire && (load_ctx == CTX_W'(c)) && (ctx_state[c] == CTX_FREE);
    assign load_end[c] = load_fire && (load_ctx == CTX_W'(c)) && load_last;
    assign cancel_now[c] = cancel_valid && (cancel_ctx == CTX_W'(c)) && holds_job[c];
    assign yield_now[c] = yield_valid && (yield_ctx == CTX_W'(c)) &&
        (ctx_state[c] != CTX_FREE) && (ctx_state[c] != CTX_UNLOADING);
    assign startable[c] = waiting[c] && ((ctx_state[c] != CTX_LOADED) || cache_complete[c]) &&
        !(yield_pending[c] || yield_now[c] || cancel_now[c]);
    assign may_start[c] = startable[c] && (ctx_desc[c].host || !switch_placed);
    assign start_here[c] = start && (start_ctx == CTX_W'(c)) && (ctx_state[c] != CTX_RUNNING);
    assign unloading[c] = (ctx_state[c] == CTX_UNLOADING);
  end

  // a switch holds while its target still has a job to run
  assign switch_live = switch_pending && holds_job[switch_target] && !yield_pending[switch_target];

  // outcome of the pass that just drained: a decode pass whose kept word had no failed check ends
  // the decode, and so does the count pass
  assign pass_end = running && !pipe_busy;
  assign decode = (pass_kind == PASS_DECODE);
  assign iterations_next = (ctx_iterations[pass_ctx] == ITER_MAX) ? ITER_MAX :
      ctx_iterations[pass_ctx] + 1'b1;
  assign end_next_kind = (iterations_next >= ctx_desc[pass_ctx].iter_budget) ? PASS_COUNT :
      PASS_DECODE;

  always_comb begin
    end_finishes = 1'b1;
    end_finish   = FINISH_OUTPUT;
    if (!decode) begin
      end_finish = (pass_weight == '0) ? FINISH_OUTPUT : FINISH_RESULT;
    end else if (kept_dirty) begin
      if (yield_pending[pass_ctx] || yield_now[pass_ctx]) begin
        end_finish = FINISH_RETURN;
      end else begin
        end_finishes = 1'b0;
      end
    end
  end

  assign stays = pass_end && !end_finishes;
  assign end_suspends = stays && ((switch_live && (switch_target != pass_ctx)) ||
      (switch_placed && !ctx_desc[pass_ctx].host));
  assign keeps_running = stays && !end_suspends;

  // next context when the core has none: the switch target only, else a host job first
  assign core_free = !running || (pass_end && !keeps_running);

  // Two waiting host contexts run in the order of their loads, even when the later one has its
  // cache first, because the earlier one was placed first and a later host job waits for it.
  assign hosts_queued = holds_job[0] && holds_job[1] && ctx_desc[0].host && ctx_desc[1].host;

  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    if (switch_live) begin
      pick_valid = startable[switch_target];
      pick       = switch_target;
    end else if (hosts_queued) begin
      pick_valid = startable[first_loaded];
      pick       = first_loaded;
    end else begin
      for (int c = CONTEXTS - 1; c >= 0; c--) begin
        if (may_start[c] && (!pick_valid || !ctx_desc[pick].host || ctx_desc[c].host)) begin
          pick_valid = 1'b1;
          pick       = CTX_W'(c);
        end
      end
    end
  end

  assign start = keeps_running || (core_free && pick_valid);
  assign start_ctx = keeps_running ? pass_ctx : pick;
  assign start_kind = keeps_running ? end_next_kind : next_kind[pick];

  // iteration t keeps its decisions in bank t mod 2, and the pass after it reads them there
  assign start_bank = keeps_running ? iterations_next[0] : ctx_iterations[pick][0];

  // the drain is seen one cycle late, which keeps the pipeline valids off the decision path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_busy <= 1'b0;
    end else begin
      pipe_busy <= pass_busy || start;
    end
  end

  // pass parameters, held until the next start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running            <= 1'b0;
      pass_ctx           <= '0;
      pass_kind          <= PASS_DECODE;
      pass_zero_messages <= 1'b1;
      pass_z             <= Z_256;
      pass_offset        <= '0;
      pass_bank          <= 1'b0;
      kept_dirty         <= 1'b0;
    end else begin
      if (start) begin
        running            <= 1'b1;
        pass_ctx           <= start_ctx;
        pass_kind          <= start_kind;
        pass_zero_messages <= !keeps_running && (ctx_iterations[pick] == '0);
        pass_z             <= cache_header[start_ctx].hdr0.z_sel;
        pass_offset        <= cache_header[start_ctx].hdr1.ms_offset;
        pass_bank          <= start_bank;
        kept_dirty         <= 1'b0;
      end else begin
        if (pass_end) begin
          running <= 1'b0;
        end
        if (kept_fail) begin
          kept_dirty <= 1'b1;
        end
      end
    end
  end

  // switch request, taken at the next preemption point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_pending <= 1'b0;
      switch_target  <= '0;
    end else if (switch_valid) begin
      switch_pending <= holds_job[switch_ctx];
      switch_target  <= switch_ctx;
    end else if (!switch_live || (start && (start_ctx == switch_target))) begin
      switch_pending <= 1'b0;
    end
  end

  // A switch naming a free context is for a host job placed there and not yet loading, so
  // background work waits as it would for a loading target. The hold lapses a cycle after the
  // requests stop, as they do when that job is cancelled by a drain or an abort.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_placed <= 1'b0;
    end else begin
      switch_placed <= switch_valid && (ctx_state[switch_ctx] == CTX_FREE);
    end
  end

  // the context loaded before the other, meaningful while both hold a job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_loaded <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (load_first[c]) begin
          first_loaded <= CTX_W'(CONTEXTS - 1 - c);
        end
      end
    end
  end

  // context states
  ctx_state_e [CONTEXTS-1:0] ctx_state_next;
  logic [CONTEXTS-1:0][ITER_W-1:0] ctx_iterations_next;
  logic [CONTEXTS-1:0][SYN_W-1:0] ctx_weight_next;
  logic [CONTEXTS-1:0] word_bank_next;
  finish_e [CONTEXTS-1:0] finish_next;
  pass_e [CONTEXTS-1:0] next_kind_next;
  logic [CONTEXTS-1:0] yield_pending_next;
  logic [CONTEXTS-1:0] out_started_next;

  always_comb begin
    ctx_state_next = ctx_state;
    ctx_iterations_next = ctx_iterations;
    ctx_weight_next = ctx_weight;
    word_bank_next = word_bank;
    finish_next = finish;
    next_kind_next = next_kind;
    yield_pending_next = yield_pending;
    out_started_next = out_started;
    for (int c = 0; c < CONTEXTS; c++) begin
      case (ctx_state[c])
        CTX_FREE: begin
          if (load_first[c]) begin
            ctx_state_next[c]      = load_last ? CTX_LOADED : CTX_LOADING;
            ctx_iterations_next[c] = '0;
            ctx_weight_next[c]     = '0;
            next_kind_next[c]      = PASS_DECODE;
            yield_pending_next[c]  = 1'b0;
            out_started_next[c]    = 1'b0;
          end
        end
        CTX_LOADING: begin
          if (cancel_now[c]) begin
            ctx_state_next[c]     = CTX_FREE;
            yield_pending_next[c] = 1'b0;
          end else begin
            if (load_end[c]) begin
              ctx_state_next[c] = CTX_LOADED;
            end
            if (yield_now[c]) begin
              yield_pending_next[c] = 1'b1;
            end
          end
        end
        CTX_LOADED, CTX_SUSPENDED: begin
          if (cancel_now[c]) begin
            ctx_state_next[c]     = CTX_FREE;
            yield_pending_next[c] = 1'b0;
          end else if (yield_now[c] || yield_pending[c]) begin
            ctx_state_next[c]     = CTX_UNLOADING;
            finish_next[c]        = FINISH_RETURN;
            yield_pending_next[c] = 1'b0;
          end else if (start_here[c]) begin
            ctx_state_next[c] = CTX_RUNNING;
          end
        end
        CTX_RUNNING: begin
          if (pass_end && (pass_ctx == CTX_W'(c))) begin
            if (!decode) begin
              ctx_weight_next[c] = pass_weight;
            end else begin
              ctx_iterations_next[c] = iterations_next;
              next_kind_next[c]      = end_next_kind;
            end
            if (end_finishes) begin
              ctx_state_next[c]     = CTX_UNLOADING;
              finish_next[c]        = end_finish;
              word_bank_next[c]     = pass_bank;
              yield_pending_next[c] = 1'b0;
            end else if (end_suspends) begin
              ctx_state_next[c] = CTX_SUSPENDED;
            end
          end else if (yield_now[c]) begin
            yield_pending_next[c] = 1'b1;
          end
        end
        CTX_UNLOADING: begin
          if (unload_start && (unload_start_ctx == CTX_W'(c))) begin
            out_started_next[c] = 1'b1;
          end
          if ((unload_done && (unload_ctx == CTX_W'(c))) ||
              (result_valid && result_ready && (result_ctx == CTX_W'(c))) ||
              (return_valid && return_ready && (return_ctx == CTX_W'(c)))) begin
            ctx_state_next[c] = CTX_FREE;
          end
        end
        default: ctx_state_next[c] = CTX_FREE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state      <= {CONTEXTS{CTX_FREE}};
      ctx_iterations <= '0;
      ctx_weight     <= '0;
      word_bank      <= '0;
      finish         <= {CONTEXTS{FINISH_OUTPUT}};
      next_kind      <= {CONTEXTS{PASS_DECODE}};
      yield_pending  <= '0;
      out_started    <= '0;
    end else begin
      ctx_state      <= ctx_state_next;
      ctx_iterations <= ctx_iterations_next;
      ctx_weight     <= ctx_weight_next;
      word_bank      <= word_bank_next;
      finish         <= finish_next;
      next_kind      <= next_kind_next;
      yield_pending  <= yield_pending_next;
      out_started    <= out_started_next;
    end
  end

  // cycles spent suspended since the load, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_suspended <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        // the later if wins, with no else-if, so the equivalence reference has no unknown default
        if ((ctx_state[c] == CTX_SUSPENDED) && (ctx_suspended[c] != SUSPENDED_MAX)) begin
          ctx_suspended[c] <= ctx_suspended[c] + 1'b1;
        end
        if (load_first[c]) begin
          ctx_suspended[c] <= '0;
        end
      end
    end
  end

  // descriptors reset too, so the status of a free context is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_desc <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (load_first[c]) begin
          ctx_desc[c] <= load_desc;
        end
      end
    end
  end

  // decisions of a successful decode, one context at a time
  always_comb begin
    unload_start     = 1'b0;
    unload_start_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (unloading[c] && (finish[c] == FINISH_OUTPUT) && !out_started[c] && !unload_busy) begin
        unload_start     = 1'b1;
        unload_start_ctx = CTX_W'(c);
      end
    end
  end

  // failed decodes and returned jobs, each held until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_ctx   <= '0;
      return_valid <= 1'b0;
      return_ctx   <= '0;
    end else begin
      if (result_valid) begin
        if (result_ready) begin
          result_valid <= 1'b0;
        end
      end else begin
        for (int c = CONTEXTS - 1; c >= 0; c--) begin
          if (unloading[c] && (finish[c] == FINISH_RESULT)) begin
            result_valid <= 1'b1;
            result_ctx   <= CTX_W'(c);
          end
        end
      end
      if (return_valid) begin
        if (return_ready) begin
          return_valid <= 1'b0;
        end
      end else begin
        for (int c = CONTEXTS - 1; c >= 0; c--) begin
          if (unloading[c] && (finish[c] == FINISH_RETURN)) begin
            return_valid <= 1'b1;
            return_ctx   <= CTX_W'(c);
          end
        end
      end
    end
  end

  assign result.job             = ctx_desc[result_ctx].job;
  assign result.core            = CORE_W'(CORE_ID);
  assign result.success         = 1'b0;
  assign result.iterations      = ctx_iterations[result_ctx];
  assign result.syndrome_weight = ctx_weight[result_ctx];
  assign result.suspended       = ctx_suspended[result_ctx];
  assign return_data.job        = ctx_desc[return_ctx].job;
  assign return_data.suspended  = ctx_suspended[return_ctx];
  assign unload_bank            = word_bank[unload_ctx];

  // status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iteration_done <= 1'b0;
      iteration_host <= 1'b0;
    end else begin
      iteration_done <= pass_end && decode;
      iteration_host <= ctx_desc[pass_ctx].host;
    end
  end

  assign idle = rst_n && (ctx_state == {CONTEXTS{CTX_FREE}});

`ifndef SYNTHESIS
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      (ctx_state[c] == CTX_RUNNING) |-> running && (pass_ctx == CTX_W'(c)))
    else $error("kyl_soft_ctx: context %0d runs without its pass", c);
    assert property (@(posedge clk) disable iff (!rst_n)
      load_fire && (load_ctx == CTX_W'(c)) |->
        (ctx_state[c] == CTX_FREE) || (ctx_state[c] == CTX_LOADING))
    else $error("kyl_soft_ctx: load beat into context %0d, which is not loading", c);
    assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && (cancel_ctx == CTX_W'(c)) |-> (ctx_state[c] != CTX_RUNNING))
    else $error("kyl_soft_ctx: cancel of running context %0d", c);
    assert property (@(posedge clk) disable iff (!rst_n)
      start_here[c] |-> waiting[c] && (ctx_state[c] != CTX_LOADED || cache_complete[c]))
    else $error("kyl_soft_ctx: context %0d started without a complete load and cache", c);
    assert property (@(posedge clk) disable iff (!rst_n)
      load_first[c] |-> (load_desc.iter_budget != '0) &&
        (load_desc.iter_budget <= ITER_W'(MAX_ITER)))
    else
      $error(
          "kyl_soft_ctx: iteration budget %0d outside 1 to %0d", load_desc.iter_budget, MAX_ITER
      );
  end
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_count_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      (ctx_state[c] != CTX_SUSPENDED) && !load_first[c] |=> $stable(
        ctx_suspended[c]
    ))
    else $error("kyl_soft_ctx: suspended count of context %0d moved outside a suspension", c);
  end
  assert property (@(posedge clk) disable iff (!rst_n) start && hosts_queued && !switch_live |->
    (start_ctx == first_loaded))
  else
    $error("kyl_soft_ctx: host context %0d started ahead of the one loaded before it", start_ctx);
  assert property (@(posedge clk) disable iff (!rst_n) kept_fail |-> running && decode)
  else $error("kyl_soft_ctx: kept-word check outside a decode pass");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running || pass_end)
  else $error("kyl_soft_ctx: pass started while one runs");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ctx_state[0] == CTX_RUNNING, ctx_state[1] == CTX_RUNNING}
  ))
  else $error("kyl_soft_ctx: two contexts running");
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_placed_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      switch_placed && stays && (pass_ctx == CTX_W'(c)) && !ctx_desc[c].host |=>
        (ctx_state[c] == CTX_SUSPENDED))
    else $error("kyl_soft_ctx: background context %0d went on beside a placed host job", c);
    assert property (@(posedge clk) disable iff (!rst_n)
      switch_placed && core_free && startable[c] && ctx_desc[c].host |->
        start && ctx_desc[start_ctx].host)
    else $error("kyl_soft_ctx: host context %0d held back beside a placed host job", c);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
    switch_placed && start |-> ctx_desc[start_ctx].host)
  else $error("kyl_soft_ctx: background context %0d started beside a placed host job", start_ctx);
  assert property (@(posedge clk) disable iff (!rst_n) switch_placed |-> !switch_pending)
  else $error("kyl_soft_ctx: switch held for a context with a job and for a free one");
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && !result_ready |=> result_valid && $stable(
      result
  ))
  else $error("kyl_soft_ctx: result changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    return_valid && !return_ready |=> return_valid && $stable(
      return_data
  ))
  else $error("kyl_soft_ctx: returned job changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {load_fire, cancel_valid, switch_valid, yield_valid, result_ready, return_ready, pass_busy}
  ))
  else $error("kyl_soft_ctx: unknown control input");
`endif

endmodule
