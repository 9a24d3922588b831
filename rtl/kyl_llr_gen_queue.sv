module kyl_llr_gen_queue
  import kyl_pkg::*;
#(
    parameter type launch_t = kyl_soft_launch_t,
    parameter type return_t = kyl_soft_return_t,
    localparam int unsigned ENTRIES = NUM_SOFT * NUM_CTX,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // launches from the job table
    input  logic    launch_valid,
    output logic    launch_ready,
    input  launch_t launch,

    // cancel requests from the scheduler
    input logic      cancel_req_valid,
    input soft_idx_t cancel_req_core,
    input ctx_idx_t  cancel_req_ctx,

    // the next load, taken when the engine is idle
    output logic    start_valid,
    input  logic    start_ready,
    output launch_t start_launch,

    // the load in the engine
    output logic loading_cancel,
    input  logic loading_opened,
    input  logic loading_done,
    input  logic loading_cancelled,

    // jobs handed back to the job table
    output logic    return_valid,
    input  logic    return_ready,
    output return_t return_data,

    // a launch is held for that core and context
    output logic [NUM_SOFT-1:0][NUM_CTX-1:0] pending
);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [ENTRIES-1:0] entry_mask_t;
  typedef logic [NUM_JOBS-1:0] job_mask_t;

  typedef enum logic [1:0] {
    ENTRY_EMPTY   = 2'd0,
    ENTRY_QUEUED  = 2'd1,
    ENTRY_LOADING = 2'd2,
    ENTRY_RETURN  = 2'd3
  } entry_state_e;

  // one entry per core and context, since a context holds at most one launch
  entry_state_e [ENTRIES-1:0] state;
  launch_t      [ENTRIES-1:0] stored;
  entry_mask_t  [ENTRIES-1:0] older;
  entry_mask_t                kept;

  entry_t                     arrive_entry;
  logic                       arrive;
  entry_t                     cancel_entry;

  entry_mask_t                queued;
  entry_mask_t                loading;
  entry_mask_t                dropped;
  entry_mask_t                candidates;
  entry_mask_t                host_candidates;
  entry_mask_t                pool;
  entry_mask_t                oldest;
  entry_t                     start_entry;
  logic                       start;
  logic                       host_waiting;

  job_mask_t                  marked;
  entry_t                     loading_entry;
  job_id_t                    loading_job;
  logic                       loading_host;
  logic                       request_now;
  logic                       load_requested;
  logic                       put_back;

  logic                       return_take;
  entry_t                     return_entry;
  entry_mask_t                returning;
  entry_t                     return_pick;

  // A dispatch goes only to a context whose entry is empty, so the ready flop is high from the
  // first cycle after reset. A launch for a busy entry is an error and is not stored.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_ready <= 1'b0;
    end else begin
      launch_ready <= 1'b1;
    end
  end

  assign arrive_entry = {launch.core, launch.ctx};
  assign arrive       = launch_valid && launch_ready && (state[arrive_entry] == ENTRY_EMPTY);
  assign cancel_entry = {cancel_req_core, cancel_req_ctx};

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      queued[e]          = (state[e] == ENTRY_QUEUED);
      loading[e]         = (state[e] == ENTRY_LOADING);
      dropped[e]         = queued[e] && cancel_req_valid && (cancel_entry == entry_t'(e));
      candidates[e]      = queued[e] && !dropped[e];
      host_candidates[e] = candidates[e] && stored[e].host;
    end
  end

  // host launches first, oldest first within a class
  assign pool         = (host_candidates != '0) ? host_candidates : candidates;
  assign host_waiting = (host_candidates != '0);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      oldest[e] = pool[e];
      for (int j = 0; j < ENTRIES; j++) begin
        if (pool[j] && older[j][e]) oldest[e] = 1'b0;
      end
    end
  end

  always_comb begin
    start_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (oldest[e]) start_entry = entry_t'(e);
    end
  end

  assign start_valid  = (pool != '0);
  assign start_launch = stored[start_entry];
  assign start        = start_valid && start_ready;

  // a scheduler cancel of the load, or a host launch waiting behind a background load that is
  // not kept or not yet opened
  always_comb begin
    loading_cancel = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (loading[e] && cancel_req_valid && (cancel_entry == entry_t'(e))) loading_cancel = 1'b1;
      if (loading[e] && !stored[e].host && host_waiting && (!kept[e] || !loading_opened)) begin
        loading_cancel = 1'b1;
      end
    end
  end

  always_comb begin
    loading_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (loading[e]) loading_entry = entry_t'(e);
    end
  end

  assign loading_job  = stored[loading_entry].job;
  assign loading_host = stored[loading_entry].host;

  // A load that sent the core nothing goes back to the queue, unless a cancel request asked for
  // its end. A request in the cycle the cancel finishes still counts, since the entry is not
  // queued yet to drop it.
  assign request_now  = cancel_req_valid && loading[cancel_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_requested <= 1'b0;
    end else if (start) begin
      load_requested <= 1'b0;
    end else if (request_now) begin
      load_requested <= 1'b1;
    end
  end

  assign put_back = loading_cancelled && !loading_opened && !load_requested && !request_now;

  // Job marks, set by a cancelled background load and cleared by a finished load. A mark
  // outlives a job that ends without a finished load, so the next job of that id keeps its
  // first background load too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked <= '0;
    end else if (loading_done) begin
      marked[loading_job] <= 1'b0;
    end else if (loading_cancelled && !loading_host && !put_back) begin
      marked[loading_job] <= 1'b1;
    end
  end

  // entry states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= {ENTRIES{ENTRY_EMPTY}};
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        case (state[e])
          ENTRY_EMPTY: begin
            if (arrive && (arrive_entry == entry_t'(e))) state[e] <= ENTRY_QUEUED;
          end
          ENTRY_QUEUED: begin
            if (dropped[e]) begin
              state[e] <= ENTRY_RETURN;
            end else if (start && (start_entry == entry_t'(e))) begin
              state[e] <= ENTRY_LOADING;
            end
          end
          ENTRY_LOADING: begin
            if (loading_done) begin
              state[e] <= ENTRY_EMPTY;
            end else if (put_back) begin
              state[e] <= ENTRY_QUEUED;
            end else if (loading_cancelled) begin
              state[e] <= ENTRY_RETURN;
            end
          end
          ENTRY_RETURN: begin
            if (return_take && (return_entry == entry_t'(e))) state[e] <= ENTRY_EMPTY;
          end
          default: state[e] <= ENTRY_EMPTY;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrive) stored[arrive_entry] <= launch;
  end

  // the mark is latched on arrival, which keeps the job lookup off the cancel path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept <= '0;
    end else if (arrive) begin
      kept[arrive_entry] <= marked[launch.job];
    end
  end

  // arrival order, older[i][j] set when i came before j
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older <= '0;
    end else if (arrive) begin
      for (int e = 0; e < ENTRIES; e++) begin
        older[arrive_entry][e] <= 1'b0;
        older[e][arrive_entry] <= (e != int'(arrive_entry));
      end
    end
  end

  // return port, one registered choice held until taken; the register also puts a cancelled
  // load's return one cycle after its cancel pulse
  assign return_take = return_valid && return_ready;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      returning[e] = (state[e] == ENTRY_RETURN) && !(return_valid && (return_entry == entry_t'(e)));
    end
    return_pick = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (returning[e]) return_pick = entry_t'(e);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid <= 1'b0;
      return_entry <= '0;
    end else if (!return_valid || return_ready) begin
      return_valid <= (returning != '0);
      return_entry <= return_pick;
    end
  end

  always_comb begin
    return_data     = '0;
    return_data.job = stored[return_entry].job;
  end

  // Pending leaves flops, set to the entry states of the next cycle. A queued entry stays busy
  // whether it starts, is dropped or waits, which keeps the choice of the next load off this path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        case (state[e])
          ENTRY_EMPTY: pending[e/NUM_CTX][e%NUM_CTX] <= arrive && (arrive_entry == entry_t'(e));
          ENTRY_LOADING: pending[e/NUM_CTX][e%NUM_CTX] <= !loading_done;
          ENTRY_QUEUED: pending[e/NUM_CTX][e%NUM_CTX] <= 1'b1;
          ENTRY_RETURN:
          pending[e/NUM_CTX][e%NUM_CTX] <= !(return_take && (return_entry == entry_t'(e)));
          default: pending[e/NUM_CTX][e%NUM_CTX] <= 1'b0;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // launch port
  a_launch_never_refused :
  assert property (launch_valid |-> launch_ready && (state[arrive_entry] == ENTRY_EMPTY))
  else
    $error(
        "kyl_llr_gen: launch for core %0d context %0d refused, its entry is busy",
        launch.core,
        launch.ctx
    );

  a_launch_held :
  assert property (launch_valid && !launch_ready |=> launch_valid && $stable(launch));

  for (genvar e = 0; e < ENTRIES; e++) begin : g_pending_checks
    a_pending_state :
    assert property (pending[e/NUM_CTX][e%NUM_CTX] == (state[e] != ENTRY_EMPTY));
  end

  // loads
  a_one_load :
  assert property ($onehot0(loading))
  else $error("kyl_llr_gen: two loads at once");

  a_start_when_idle :
  assert property (start |-> (loading == '0));

  a_done_with_load :
  assert property (loading_done || loading_cancelled |-> (loading != '0));

  a_done_or_cancelled :
  assert property (!(loading_done && loading_cancelled));

  // marks
  logic      load_ended;
  job_mask_t marked_before;

  a_kept_load_not_cancelled_for_host :
  assert property (loading_cancelled && !put_back && kept[loading_entry] |->
                   load_requested || request_now)
  else $error("kyl_llr_gen: kept load of job %0d cancelled for a host launch", loading_job);

  a_mark_set :
  assert property (loading_cancelled && !put_back && !loading_host |=> marked[$past(loading_job)]);

  a_mark_cleared :
  assert property (loading_done |=> !marked[$past(loading_job)]);

  always_ff @(posedge clk) begin
    load_ended    <= loading_done || (loading_cancelled && !put_back);
    marked_before <= marked;
  end

  a_mark_only_at_load_end :
  assert property ((marked != marked_before) |-> load_ended && $onehot(marked ^ marked_before));

  a_mark_taken :
  assert property (arrive |=> kept[$past(arrive_entry)] == marked_before[$past(launch.job)]);

  // put-back
  a_put_back_background :
  assert property (put_back |-> !loading_host);

  a_put_back_queued :
  assert property (put_back |=> (state[$past(loading_entry)] == ENTRY_QUEUED))
  else $error("kyl_llr_gen: job %0d not queued again after its put-back", $past(loading_job));

  a_put_back_mark :
  assert property (put_back |=> (marked == $past(marked)))
  else $error("kyl_llr_gen: put-back of job %0d changed a mark", $past(loading_job));

  a_arrive_not_loading_job :
  assert property (arrive && (loading_done || loading_cancelled) |-> (launch.job != loading_job))
  else $error("kyl_llr_gen: launch of job %0d while a load of it ends", launch.job);

  // return port
  a_return_held :
  assert property (return_valid && !return_ready |=> return_valid && $stable(return_data));

  a_return_entry :
  assert property (return_valid |-> (state[return_entry] == ENTRY_RETURN));

  a_no_unknown_input :
  assert property (!$isunknown({launch_valid, cancel_req_valid, return_ready}));
`endif

endmodule
