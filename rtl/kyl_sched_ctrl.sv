module kyl_sched_ctrl
  import kyl_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // contexts as the scheduler sees them
    input  ctx_state_e [NUM_SOFT-1:0][NUM_CTX-1:0] ctx_state,
    input  logic       [NUM_SOFT-1:0][NUM_CTX-1:0] taken,
    input  logic       [NUM_SOFT-1:0][NUM_CTX-1:0] held_host,
    input  logic       [NUM_SOFT-1:0][NUM_CTX-1:0] leaving,
    input  logic       [NUM_SOFT-1:0][NUM_CTX-1:0] ready,
    input  logic       [NUM_SOFT-1:0]              background_turn,
    // requests to the cores and the generator, one cycle after the state they answer
    output logic       [NUM_SOFT-1:0]              switch_valid,
    output ctx_idx_t   [NUM_SOFT-1:0]              switch_ctx,
    output logic       [NUM_SOFT-1:0]              yield_valid,
    output ctx_idx_t   [NUM_SOFT-1:0]              yield_ctx,
    output logic                                   cancel_req_valid,
    output soft_idx_t                              cancel_req_core,
    output ctx_idx_t                               cancel_req_ctx
);

  localparam int unsigned NUM_SLOTS_CTX = NUM_SOFT * NUM_CTX;

  // contexts that must leave, and how
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] yield_need;
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] cancel_need;
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] host_waits;
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] background_held;
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] host_running;
  logic [NUM_SOFT-1:0][NUM_CTX-1:0] background_resumable;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        yield_need[core][ctx] = leaving[core][ctx] && ((ctx_state[core][ctx] == CTX_LOADED) ||
            (ctx_state[core][ctx] == CTX_RUNNING) || (ctx_state[core][ctx] == CTX_SUSPENDED));
        cancel_need[core][ctx] = leaving[core][ctx] && ((ctx_state[core][ctx] == CTX_LOADING) ||
            (ctx_state[core][ctx] == CTX_FREE));
        host_waits[core][ctx] = taken[core][ctx] && held_host[core][ctx] &&
            (ctx_state[core][ctx] != CTX_RUNNING) && (ctx_state[core][ctx] != CTX_UNLOADING);
        background_held[core][ctx] = taken[core][ctx] && !held_host[core][ctx] &&
            (ctx_state[core][ctx] != CTX_UNLOADING);
        host_running[core][ctx] = taken[core][ctx] && held_host[core][ctx] &&
            (ctx_state[core][ctx] == CTX_RUNNING);
        background_resumable[core][ctx] = taken[core][ctx] && !held_host[core][ctx] &&
            ready[core][ctx] && (ctx_state[core][ctx] != CTX_RUNNING);
      end
    end
  end

  // choice of the next context of a core that holds work of both kinds
  // The request is repeated every cycle and names the running context when that one should go
  // on, which withdraws a switch the core took earlier but that the credits no longer allow.
  logic     [NUM_SOFT-1:0] switch_next;
  ctx_idx_t [NUM_SOFT-1:0] switch_ctx_next;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      switch_next[core]     = 1'b0;
      switch_ctx_next[core] = '0;
      for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
        if (host_waits[core][ctx] && (background_held[core] != '0)) begin
          switch_next[core] = 1'b1;
          if (!background_turn[core]) begin
            switch_ctx_next[core] = ctx_idx_t'(ctx);
          end else begin
            switch_ctx_next[core] = ctx_idx_t'(NUM_CTX - 1 - ctx);
          end
        end
        if (host_running[core][ctx] && (background_resumable[core] != '0)) begin
          switch_next[core] = 1'b1;
          if (background_turn[core]) begin
            switch_ctx_next[core] = ctx_idx_t'(NUM_CTX - 1 - ctx);
          end else begin
            switch_ctx_next[core] = ctx_idx_t'(ctx);
          end
        end
      end
    end
  end

  // yields alternate between the contexts of a core, so a running one never starves the other
  logic     [NUM_SOFT-1:0] yield_turn;
  logic     [NUM_SOFT-1:0] yield_next;
  ctx_idx_t [NUM_SOFT-1:0] yield_ctx_next;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      yield_next[core] = yield_need[core] != '0;
      if (yield_need[core][yield_turn[core]]) begin
        yield_ctx_next[core] = ctx_idx_t'(yield_turn[core]);
      end else begin
        yield_ctx_next[core] = ctx_idx_t'(!yield_turn[core]);
      end
    end
  end

  // cancels of queued and loading contexts, in rotation
  logic [NUM_SLOTS_CTX-1:0] cancel_request;
  logic [NUM_SLOTS_CTX-1:0] cancel_grant;
  logic [$clog2(NUM_SLOTS_CTX)-1:0] cancel_index;
  logic cancel_any;

  assign cancel_request = cancel_need;

  kyl_rr_arb #(
      .N(NUM_SLOTS_CTX)
  ) u_cancel_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (cancel_request),
      .advance    (cancel_any),
      .grant      (cancel_grant),
      .grant_index(cancel_index),
      .grant_valid(cancel_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_valid     <= '0;
      switch_ctx       <= '0;
      yield_valid      <= '0;
      yield_ctx        <= '0;
      yield_turn       <= '0;
      cancel_req_valid <= 1'b0;
      cancel_req_core  <= '0;
      cancel_req_ctx   <= '0;
    end else begin
      switch_valid     <= switch_next;
      switch_ctx       <= switch_ctx_next;
      yield_valid      <= yield_next;
      yield_ctx        <= yield_ctx_next;
      yield_turn       <= ~yield_turn;
      cancel_req_valid <= cancel_any;
      cancel_req_core  <= cancel_index[CTX_IDX_W+:SOFT_W];
      cancel_req_ctx   <= cancel_index[CTX_IDX_W-1:0];
    end
  end

`ifndef SYNTHESIS
  // a yield or cancel only ever reaches a context that must leave
  for (genvar core = 0; core < NUM_SOFT; core++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      yield_next[core] |-> leaving[core][yield_ctx_next[core]])
    else
      $error(
          "kyl_sched_ctrl: yield of core %0d context %0d that may stay", core, yield_ctx_next[core]
      );

    // a switch names the host context unless it is the background context's turn
    assert property (@(posedge clk) disable iff (!rst_n)
      switch_next[core] && !background_turn[core] |->
        taken[core][switch_ctx_next[core]] && held_host[core][switch_ctx_next[core]])
    else $error("kyl_sched_ctrl: core %0d switched away from host work out of turn", core);

    assert property (@(posedge clk) disable iff (!rst_n)
      switch_next[core] && background_turn[core] |->
        taken[core][switch_ctx_next[core]] && !held_host[core][switch_ctx_next[core]])
    else $error("kyl_sched_ctrl: core %0d switched to host work in the background turn", core);
  end

  assert property (@(posedge clk) disable iff (!rst_n) cancel_any |-> $onehot(
      cancel_grant
  ) && ((cancel_grant & cancel_request) == cancel_grant))
  else $error("kyl_sched_ctrl: cancel granted to a context that need not leave");
`endif

endmodule
