-- each constant, set true, takes back one stated bypass or stall and leads to a counterexample
const
  PENDING_AT_FIRST_BEAT: false;
  STALE_WINNER: false;
  DISPATCH_PENDING_ONE_CYCLE: false;
  RETURN_BEFORE_CANCEL: false;
  CHOICE_BY_POOL_CREDIT: false;
  FIRST_HOST_ITERATION_FREE: false;
  LOADING_BACKGROUND_RUNNABLE: false;
  PROTECT_ONE_ABOVE_HALF: false;
  MASK_KEEPS_PROTECTION: false;

  -- core credit in thirds of an iteration: a target of two thirds for background work, held
  -- within one iteration's worth
  CORE_LIMIT: 3;
  TARGET: 2;
  -- bounds of the properties, derived in the soft-pool protocol section
  HOST_WAIT_LIMIT: 3;
  SHADOW_LIMIT: 5;
  IDLE_LIMIT: 1;

type
  job_t: scalarset(2);
  ctx_t: 0..1;

  job_state_t: enum { J_FREE, J_ELIGIBLE, J_OUT };
  ctx_state_t: enum { C_FREE, C_LOADING, C_LOADED, C_RUNNING, C_SUSPENDED, C_UNLOADING };

  job_r: record
    state: job_state_t;
    host: boolean;
  end;

  -- a launch in the table's dispatch queue or in the generator
  launch_r: record
    valid: boolean;
    job: job_t;
    ctx: ctx_t;
    sent: boolean;
    cancelling: boolean;
    offered: boolean;
  end;

  ctx_r: record
    state: ctx_state_t;
    job: job_t;
    ran: boolean;
  end;

  core_credit_t: -3..3;
  shadow_t: -3..6;

  event_r: record
    valid: boolean;
    job: job_t;
    ctx: ctx_t;
  end;

  request_r: record
    valid: boolean;
    ctx: ctx_t;
  end;

var
  jobs: array [job_t] of job_r;

  -- job table: dispatch queue, head first
  queue: array [0..1] of launch_r;

  -- LLR generator: one launch taken and one loading; pending is its registered status
  taken: launch_r;
  loading: launch_r;
  pending: array [ctx_t] of boolean;
  cancel_pulse: request_r;
  llr_return: event_r;
  -- a job whose background load ended cancelled keeps its next load
  marked: array [job_t] of boolean;

  -- soft core
  ctx: array [ctx_t] of ctx_r;
  core_return: event_r;
  core_result: event_r;

  -- scheduler: winner of the election pipeline, its own pending bits, control requests
  winner: event_r;
  dispatch_pending: array [ctx_t] of boolean;
  dispatch_host: array [ctx_t] of boolean;
  switch_request: request_r;
  yield_request: request_r;
  cancel_request: request_r;

  -- configuration manager
  enabled: boolean;
  draining: boolean;

  -- scheduler: protection and core credit of this core, the other core being core 0
  protect: boolean;
  core_credit: core_credit_t;
  fresh: boolean;

  -- property state: the credit as the specification counts it while the core must be protected,
  -- background passes that a runnable host context has waited, cycles a host context has idled
  must_protect: boolean;
  shadow: shadow_t;
  host_wait: 0..4;
  idle_wait: 0..2;

-- helpers

procedure clear_launch(var l: launch_r);
begin
  l.valid := false;
  undefine l.job;
  undefine l.ctx;
  undefine l.sent;
  undefine l.cancelling;
  undefine l.offered;
end;

procedure clear_event(var e: event_r);
begin
  e.valid := false;
  undefine e.job;
  undefine e.ctx;
end;

procedure clear_request(var r: request_r);
begin
  r.valid := false;
  undefine r.ctx;
end;

function host_of(j: job_t): boolean;
begin
  return jobs[j].host;
end;

-- places where a dispatched job can be
function places(j: job_t): 0..8;
var n: 0..8;
begin
  n := 0;
  for q: 0..1 do
    if queue[q].valid & queue[q].job = j then n := n + 1; end;
  end;
  if taken.valid & taken.job = j then n := n + 1; end;
  if loading.valid & loading.job = j & !loading.sent then n := n + 1; end;
  for k: ctx_t do
    if ctx[k].state != C_FREE & ctx[k].job = j then n := n + 1; end;
  end;
  if llr_return.valid & llr_return.job = j then n := n + 1; end;
  if core_return.valid & core_return.job = j then n := n + 1; end;
  if core_result.valid & core_result.job = j then n := n + 1; end;
  return n;
end;

-- a launch or a job is headed for that context, whatever the scheduler sees
function ctx_claimed(k: ctx_t): boolean;
begin
  if ctx[k].state != C_FREE then return true; end;
  for q: 0..1 do
    if queue[q].valid & queue[q].ctx = k then return true; end;
  end;
  return (taken.valid & taken.ctx = k) | (loading.valid & loading.ctx = k);
end;

-- the scheduler's view of a context: free, or the class of what it holds or will hold
function seen_free(k: ctx_t): boolean;
begin
  return ctx[k].state = C_FREE & !pending[k] & !dispatch_pending[k];
end;

function seen_background(k: ctx_t): boolean;
begin
  if ctx[k].state != C_FREE then
    return !host_of(ctx[k].job);
  end;
  return (pending[k] | dispatch_pending[k]) & !dispatch_host[k];
end;

function running_ctx_exists(): boolean;
begin
  return exists k: ctx_t do ctx[k].state = C_RUNNING end;
end;

function core_idle(): boolean;
begin
  return forall k: ctx_t do ctx[k].state = C_FREE end;
end;

function clamp_credit(value: -6..6): core_credit_t;
begin
  if value > CORE_LIMIT then return CORE_LIMIT; end;
  if value < -CORE_LIMIT then return -CORE_LIMIT; end;
  return value;
end;

-- a background context that can run: loaded, running or suspended, and not sent away by a drain
function background_runnable(): boolean;
begin
  return exists k: ctx_t do
    ctx[k].state != C_FREE & !host_of(ctx[k].job) & !draining
    & (ctx[k].state = C_LOADED | ctx[k].state = C_RUNNING | ctx[k].state = C_SUSPENDED
       | (LOADING_BACKGROUND_RUNNABLE & ctx[k].state = C_LOADING))
  end;
end;

-- the same as the specification states it, for the properties
function background_ready(): boolean;
begin
  return exists k: ctx_t do
    (ctx[k].state = C_LOADED | ctx[k].state = C_RUNNING | ctx[k].state = C_SUSPENDED)
    & !draining & !host_of(ctx[k].job)
  end;
end;

function host_ready(): boolean;
begin
  return exists k: ctx_t do
    (ctx[k].state = C_LOADED | ctx[k].state = C_SUSPENDED) & host_of(ctx[k].job)
  end;
end;

-- step of a pass of the given class to the core credit
function step_of(host: boolean): -1..2;
begin
  return host ? TARGET : TARGET - CORE_LIMIT;
end;

-- start state

startstate
begin
  for j: job_t do
    jobs[j].state := J_FREE;
    undefine jobs[j].host;
    marked[j] := false;
  end;
  for q: 0..1 do clear_launch(queue[q]); end;
  clear_launch(taken);
  clear_launch(loading);
  for k: ctx_t do
    pending[k] := false;
    ctx[k].state := C_FREE;
    undefine ctx[k].job;
    undefine ctx[k].ran;
    dispatch_pending[k] := false;
    dispatch_host[k] := false;
  end;
  clear_request(cancel_pulse);
  clear_event(llr_return);
  clear_event(core_return);
  clear_event(core_result);
  clear_event(winner);
  clear_request(switch_request);
  clear_request(yield_request);
  clear_request(cancel_request);
  enabled := true;
  draining := false;
  protect := false;
  core_credit := 0;
  fresh := false;
  must_protect := false;
  undefine shadow;
  host_wait := 0;
  idle_wait := 0;
end;

-- One rule is one clock cycle. Every unit reads the registers as they were at the start of the
-- cycle and writes its own at the end; the parameters are the inputs of the cycle: firmware
-- (0 nothing, 1 drain, 2 enable an offline core, 3 submit a host job, 4 submit a background job),
-- the job it submits, the election's next winner if any, a preemption point of the running
-- context and whether its decode ends there, the load handshake and its last beat, the table's
-- ready for returns, the table's offer of a launch, whether a column is on offer when a load
-- is stopped, and the pool credit with the other core's protection (0 credit not positive,
-- 1 positive and the other core not protected, 2 positive and the other core protected at a
-- share of 128 or less, 3 positive and the other core protected above it, 4 positive and this
-- core's class mask allowing no background class, as the protection rule sees it). Related inputs
-- share one parameter (point: 1 preemption point, 2 one where the decode ends; feed: 1 beat, 2 last
-- beat), and an input that has no effect in the cycle is held low, so that no two rules lead to
-- the same state.

ruleset firmware: 0..4; subject: job_t; elect: boolean; pick: job_t; point: 0..2; feed: 0..2;
        table_ready: boolean; launch: boolean; offered: boolean; pool: 0..4 do
rule "cycle"
  (firmware < 3 | jobs[subject].state = J_FREE)
  & (firmware != 1 | enabled)
  & (firmware != 2 | (!enabled & !draining))
  & (!elect | jobs[pick].state = J_ELIGIBLE)
  & (point = 0 | (running_ctx_exists() & !fresh))
  & (feed = 0 | loading.valid)
  & (!offered | loading.valid)
  & (!launch | queue[0].valid)
  & (!table_ready | llr_return.valid | core_return.valid)
  & (pool <= 1 | background_runnable())
==>
var
  boundary: boolean;
  ends: boolean;
  beat: boolean;
  last: boolean;
  credit: boolean;
  other: 0..2;
  protectable: boolean;
  next_jobs: array [job_t] of job_r;
  next_queue: array [0..1] of launch_r;
  next_taken: launch_r;
  next_loading: launch_r;
  next_pending: array [ctx_t] of boolean;
  next_pulse: request_r;
  next_llr_return: event_r;
  next_marked: array [job_t] of boolean;
  next_ctx: array [ctx_t] of ctx_r;
  next_core_return: event_r;
  next_core_result: event_r;
  next_winner: event_r;
  next_dispatch_pending: array [ctx_t] of boolean;
  next_dispatch_host: array [ctx_t] of boolean;
  next_switch: request_r;
  next_yield: request_r;
  next_cancel: request_r;
  next_enabled: boolean;
  next_draining: boolean;
  dispatched: boolean;
  dispatch_ctx: ctx_t;
  free_count: 0..2;
  running: ctx_t;
  has_running: boolean;
  runnable: boolean;
  room: boolean;
  ahead: -6..6;
  turn: boolean;
  host_found: boolean;
  host_ctx: ctx_t;
  background_found: boolean;
  background_ctx: ctx_t;
  next_protect: boolean;
  next_credit: -6..6;
  starting: boolean;
  base: -6..9;
begin
  boundary := point >= 1;
  ends := point = 2;
  beat := feed >= 1;
  last := feed = 2;
  credit := pool >= 1;
  other := (pool >= 1 & pool <= 3) ? pool - 1 : 0;
  protectable := pool != 4;
  next_jobs := jobs;
  next_queue := queue;
  next_taken := taken;
  next_loading := loading;
  next_pulse := cancel_pulse;
  next_llr_return := llr_return;
  next_marked := marked;
  next_ctx := ctx;
  next_core_return := core_return;
  next_core_result := core_result;
  next_dispatch_pending := dispatch_pending;
  next_dispatch_host := dispatch_host;
  next_enabled := enabled;
  next_draining := draining;
  clear_request(next_switch);
  clear_request(next_yield);
  clear_request(next_cancel);
  clear_event(next_winner);

  -- firmware
  if firmware = 1 then
    next_enabled := false;
    next_draining := true;
  elsif firmware = 2 then
    next_enabled := true;
  elsif firmware >= 3 then
    next_jobs[subject].state := J_ELIGIBLE;
    next_jobs[subject].host := firmware = 3;
  end;

  -- scheduler: dispatch of the winner registered last cycle; the job must still be eligible
  dispatched := false;
  if winner.valid & enabled & (STALE_WINNER | jobs[winner.job].state = J_ELIGIBLE)
     & !next_queue[1].valid then
    for k: ctx_t do
      if !dispatched & seen_free(k)
         & (host_of(winner.job) | !seen_background(1 - k)) then
        dispatched := true;
        dispatch_ctx := k;
      end;
    end;
  end;
  if dispatched then
    assert !ctx_claimed(dispatch_ctx) "dispatch into a context that holds or expects a job";
    assert jobs[winner.job].state = J_ELIGIBLE "dispatch of a job that is not eligible";
    next_jobs[winner.job].state := J_OUT;
    if next_queue[0].valid then
      next_queue[1].valid := true;
      next_queue[1].job := winner.job;
      next_queue[1].ctx := dispatch_ctx;
      next_queue[1].sent := false;
      next_queue[1].cancelling := false;
    else
      next_queue[0].valid := true;
      next_queue[0].job := winner.job;
      next_queue[0].ctx := dispatch_ctx;
      next_queue[0].sent := false;
      next_queue[0].cancelling := false;
    end;
    next_dispatch_pending[dispatch_ctx] := true;
    next_dispatch_host[dispatch_ctx] := host_of(winner.job);
  end;

  -- scheduler: its own pending bit ends once the generator or the core shows the context
  for k: ctx_t do
    if dispatch_pending[k] & (DISPATCH_PENDING_ONE_CYCLE | pending[k] | ctx[k].state != C_FREE)
       & !(dispatched & dispatch_ctx = k) then
      next_dispatch_pending[k] := false;
    end;
  end;

  -- scheduler: the election pipeline
  if elect then
    next_winner.valid := true;
    next_winner.job := pick;
  end;

  -- scheduler: controls
  has_running := false;
  for k: ctx_t do
    if ctx[k].state = C_RUNNING then
      has_running := true;
      running := k;
    end;
  end;
  -- protection of this core: granted behind the other core, which is lower-numbered, unless both
  -- may be protected; kept while the credit is positive, the core may take background work and
  -- the background context is runnable
  runnable := background_runnable();
  room := other = 0 | (other = 2 & !PROTECT_ONE_ABOVE_HALF);
  next_protect := credit & runnable & room & (protectable | MASK_KEEPS_PROTECTION);
  assert !(next_protect & !protectable) "protection of a core whose mask allows no background work";

  -- choice at the next preemption point: the core credit after the running pass decides
  ahead := core_credit;
  if has_running then
    ahead := clamp_credit(core_credit + step_of(host_of(ctx[running].job)));
  end;
  turn := protect & credit & runnable & (ahead > 0 | CHOICE_BY_POOL_CREDIT);

  host_found := false;
  background_found := false;
  for k: ctx_t do
    if ctx[k].state != C_FREE & ctx[k].state != C_UNLOADING & ctx[k].state != C_RUNNING then
      if host_of(ctx[k].job) then
        if ctx[k].state != C_LOADING then
          host_found := true;
          host_ctx := k;
        end;
      elsif !draining then
        background_found := true;
        background_ctx := k;
      end;
    end;
  end;
  if !has_running then
    if turn & background_found then
      next_switch.valid := true;
      next_switch.ctx := background_ctx;
    elsif host_found then
      next_switch.valid := true;
      next_switch.ctx := host_ctx;
    elsif background_found & ctx[background_ctx].state != C_LOADING then
      next_switch.valid := true;
      next_switch.ctx := background_ctx;
    end;
  elsif host_of(ctx[running].job) then
    if turn & background_found then
      next_switch.valid := true;
      next_switch.ctx := background_ctx;
    end;
  elsif host_found & !turn then
    next_switch.valid := true;
    next_switch.ctx := host_ctx;
  end;
  if draining then
    for k: ctx_t do
      if ctx[k].state != C_FREE & ctx[k].state != C_UNLOADING & ctx[k].state != C_LOADING then
        if !host_of(ctx[k].job) then
          next_yield.valid := true;
          next_yield.ctx := k;
        end;
      elsif (ctx[k].state = C_LOADING | pending[k]) & seen_background(k) then
        next_cancel.valid := true;
        next_cancel.ctx := k;
      end;
    end;
  end;

  -- job table: the head of its dispatch queue is offered in some later cycle, and the generator
  -- takes every launch in the cycle it is offered
  if queue[0].valid & launch then
    assert !taken.valid "launch offered while the generator holds a launch for another context";
    next_taken := queue[0];
    next_queue[0] := next_queue[1];
    clear_launch(next_queue[1]);
  end;

  -- job table: returns and results
  if table_ready then
    if llr_return.valid then
      assert jobs[llr_return.job].state = J_OUT "return of a job that is not out";
      next_jobs[llr_return.job].state := J_ELIGIBLE;
      clear_event(next_llr_return);
    elsif core_return.valid then
      assert jobs[core_return.job].state = J_OUT "return of a job that is not out";
      next_jobs[core_return.job].state := J_ELIGIBLE;
      clear_event(next_core_return);
    end;
  end;
  if core_result.valid then
    assert jobs[core_result.job].state = J_OUT "result of a job that is not out";
    next_jobs[core_result.job].state := J_FREE;
    undefine next_jobs[core_result.job].host;
    clear_event(next_core_result);
  end;

  -- generator: a cancel request drops a taken launch at once and stops a load
  clear_request(next_pulse);
  if cancel_request.valid & taken.valid & taken.ctx = cancel_request.ctx
     & !llr_return.valid & !cancel_pulse.valid then
    next_llr_return.valid := true;
    next_llr_return.job := taken.job;
    next_llr_return.ctx := taken.ctx;
    clear_launch(next_taken);
  elsif cancel_request.valid & loading.valid & loading.ctx = cancel_request.ctx
        & !loading.cancelling then
    next_loading.cancelling := true;
    next_loading.offered := offered;
  end;

  -- generator: a host launch stops a background load that is not kept, and waits for a kept or
  -- a host one; the launch took the mark of its job when it arrived, and the mark cannot change
  -- while the job is in the generator
  if taken.valid & loading.valid & host_of(taken.job) & !host_of(loading.job)
     & !marked[loading.job] & !loading.cancelling then
    next_loading.cancelling := true;
    next_loading.offered := offered;
  end;

  -- generator: a stopped load ends once the core took the column on offer, with a pulse if the
  -- core took any column and the return in the next cycle; a load whose last column the core
  -- took is complete, and the stop is ignored
  if loading.valid & loading.cancelling & loading.offered & beat & last then
    if !loading.sent then
      assert ctx[loading.ctx].state = C_FREE "load into a context that is not free";
    end;
    next_ctx[loading.ctx].state := C_LOADED;
    next_ctx[loading.ctx].job := loading.job;
    next_marked[loading.job] := false;
    clear_launch(next_loading);
  elsif loading.valid & loading.cancelling & (!loading.offered | beat)
        & !llr_return.valid & !cancel_pulse.valid & !next_llr_return.valid then
    if !host_of(loading.job) then
      next_marked[loading.job] := true;
    end;
    if loading.offered & !loading.sent then
      assert ctx[loading.ctx].state = C_FREE "load into a context that is not free";
      next_ctx[loading.ctx].state := C_LOADING;
      next_ctx[loading.ctx].job := loading.job;
    end;
    if loading.sent | loading.offered then
      next_pulse.valid := true;
      next_pulse.ctx := loading.ctx;
    end;
    if !(loading.sent | loading.offered) | RETURN_BEFORE_CANCEL then
      next_llr_return.valid := true;
      next_llr_return.job := loading.job;
      next_llr_return.ctx := loading.ctx;
    end;
    clear_launch(next_loading);
  end;

  if cancel_pulse.valid & !RETURN_BEFORE_CANCEL then
    assert !next_llr_return.valid "return register taken in the cycle after a cancel";
    next_llr_return.valid := true;
    next_llr_return.job := ctx[cancel_pulse.ctx].job;
    next_llr_return.ctx := cancel_pulse.ctx;
  end;

  -- generator: one load at a time, one block column per beat
  if loading.valid & !loading.cancelling & beat then
    if !loading.sent then
      assert ctx[loading.ctx].state = C_FREE "load into a context that is not free";
      assert enabled | draining "load into an offline core";
      next_ctx[loading.ctx].state := C_LOADING;
      next_ctx[loading.ctx].job := loading.job;
      next_loading.sent := true;
    end;
    if last then
      next_ctx[loading.ctx].state := C_LOADED;
      next_ctx[loading.ctx].job := loading.job;
      next_marked[loading.job] := false;
      clear_launch(next_loading);
    end;
  end;
  if !next_loading.valid & next_taken.valid then
    next_loading := next_taken;
    clear_launch(next_taken);
  end;

  -- generator: pending from the cycle after the take to the cycle after the last column or the
  -- return handshake
  for k: ctx_t do
    if PENDING_AT_FIRST_BEAT then
      next_pending[k] := next_loading.valid & next_loading.ctx = k & next_loading.sent;
    else
      next_pending[k] := (next_taken.valid & next_taken.ctx = k)
                         | (next_loading.valid & next_loading.ctx = k)
                         | (next_pulse.valid & next_pulse.ctx = k)
                         | (next_llr_return.valid & next_llr_return.ctx = k);
    end;
  end;

  -- soft core: a cancel invalidates a loading or loaded context at once
  if cancel_pulse.valid then
    alias x: ctx[cancel_pulse.ctx] do
      assert x.state = C_LOADING | x.state = C_LOADED "cancel of a context that is not loading";
      next_ctx[cancel_pulse.ctx].state := C_FREE;
      undefine next_ctx[cancel_pulse.ctx].job;
      undefine next_ctx[cancel_pulse.ctx].ran;
    end;
  end;

  -- soft core: hand back an unloading context
  for k: ctx_t do
    if ctx[k].state = C_UNLOADING & !core_return.valid then
      next_core_return.valid := true;
      next_core_return.job := ctx[k].job;
      next_ctx[k].state := C_FREE;
      undefine next_ctx[k].job;
      undefine next_ctx[k].ran;
    end;
  end;

  -- soft core: a yielded context that is not running goes back at once; a cancel in the same
  -- cycle comes first
  if yield_request.valid & !(cancel_pulse.valid & cancel_pulse.ctx = yield_request.ctx) then
    if ctx[yield_request.ctx].state = C_LOADED | ctx[yield_request.ctx].state = C_SUSPENDED then
      next_ctx[yield_request.ctx].state := C_UNLOADING;
    end;
  end;

  -- scheduler: core credit, stepped by every iteration of the core
  next_credit := core_credit;
  if has_running & boundary then
    if !host_of(ctx[running].job) then
      next_credit := clamp_credit(core_credit + step_of(false));
    elsif runnable & !(FIRST_HOST_ITERATION_FREE & isundefined(ctx[running].ran)) then
      next_credit := clamp_credit(core_credit + step_of(true));
    end;
  end;

  -- soft core: preemption point of the running context
  if has_running then
    if boundary then
      if ends & !core_result.valid then
        next_core_result.valid := true;
        next_core_result.job := ctx[running].job;
        next_ctx[running].state := C_FREE;
        undefine next_ctx[running].job;
        undefine next_ctx[running].ran;
      elsif yield_request.valid & yield_request.ctx = running then
        next_ctx[running].state := C_UNLOADING;
      end;
      if switch_request.valid & switch_request.ctx != running
         & !(cancel_pulse.valid & cancel_pulse.ctx = switch_request.ctx)
         & (ctx[switch_request.ctx].state = C_LOADED | ctx[switch_request.ctx].state = C_SUSPENDED)
         & next_ctx[switch_request.ctx].state != C_UNLOADING then
        if next_ctx[running].state = C_RUNNING then
          next_ctx[running].state := C_SUSPENDED;
        end;
        next_ctx[switch_request.ctx].state := C_RUNNING;
      elsif switch_request.valid & switch_request.ctx != running
            & ctx[switch_request.ctx].state = C_LOADING
            & next_ctx[switch_request.ctx].state = C_LOADING
            & next_ctx[running].state = C_RUNNING then
        -- a switch to a context that still loads leaves the core waiting for the load
        next_ctx[running].state := C_SUSPENDED;
      end;
    end;
  elsif switch_request.valid
        & !(cancel_pulse.valid & cancel_pulse.ctx = switch_request.ctx)
        & (ctx[switch_request.ctx].state = C_LOADED | ctx[switch_request.ctx].state = C_SUSPENDED)
        & next_ctx[switch_request.ctx].state != C_UNLOADING then
    next_ctx[switch_request.ctx].state := C_RUNNING;
  end;

  -- configuration manager: offline once the core holds nothing and nothing is on its way
  if draining & core_idle() & !dispatch_pending[0] & !dispatch_pending[1]
     & !pending[0] & !pending[1] then
    next_draining := false;
  end;
  if firmware = 1 then
    next_draining := true;
  end;

  if FIRST_HOST_ITERATION_FREE & has_running & boundary then
    if next_ctx[running].state != C_FREE then
      next_ctx[running].ran := true;
    end;
  end;

  -- properties: a pass starts when a context becomes running or goes on at a preemption point
  starting := exists k: ctx_t do
    next_ctx[k].state = C_RUNNING & (ctx[k].state != C_RUNNING | boundary)
  end;
  if exists k: ctx_t do next_ctx[k].state = C_RUNNING & host_of(next_ctx[k].job) end
     | !host_ready() then
    host_wait := 0;
  elsif starting & host_wait < 4 then
    host_wait := host_wait + 1;
  end;
  if !has_running & host_ready() & !starting then
    if idle_wait < 2 then idle_wait := idle_wait + 1; end;
  else
    idle_wait := 0;
  end;
  -- the credit as the specification counts it, from the cycle after the one in which this core
  -- must first be protected: every host iteration adds the target, the first one included
  if must_protect & credit & background_ready() & other != 1 & protectable then
    if isundefined(shadow) then
      base := next_credit;
    elsif has_running & boundary then
      base := shadow + step_of(host_of(ctx[running].job));
    else
      base := shadow;
    end;
    if base < -CORE_LIMIT then base := -CORE_LIMIT; end;
    if base > 6 then base := 6; end;
    shadow := base;
  else
    undefine shadow;
  end;
  must_protect := credit & background_ready() & other != 1 & protectable;
  protect := next_protect;
  core_credit := next_credit;
  fresh := starting;

  jobs := next_jobs;
  queue := next_queue;
  taken := next_taken;
  loading := next_loading;
  pending := next_pending;
  cancel_pulse := next_pulse;
  llr_return := next_llr_return;
  marked := next_marked;
  ctx := next_ctx;
  core_return := next_core_return;
  core_result := next_core_result;
  winner := next_winner;
  dispatch_pending := next_dispatch_pending;
  dispatch_host := next_dispatch_host;
  for k: ctx_t do
    if !next_dispatch_pending[k] & !next_pending[k] then dispatch_host[k] := false; end;
  end;
  switch_request := next_switch;
  yield_request := next_yield;
  cancel_request := next_cancel;
  enabled := next_enabled;
  draining := next_draining;
end;
end;

-- properties

invariant "a dispatched job is in exactly one place"
  forall j: job_t do
    places(j) = (jobs[j].state = J_OUT ? 1 : 0)
  end;

invariant "at most one background context"
  !(ctx[0].state != C_FREE & ctx[1].state != C_FREE
    & !host_of(ctx[0].job) & !host_of(ctx[1].job));

invariant "at most one running context"
  !(ctx[0].state = C_RUNNING & ctx[1].state = C_RUNNING);

invariant "an offline core holds nothing"
  (!enabled & !draining) -> (core_idle() & !loading.valid & !taken.valid
                             & !queue[0].valid);

invariant "a runnable host context waits a bounded number of background passes"
  host_wait <= HOST_WAIT_LIMIT;

invariant "host work gets no more than its part while the core must be protected"
  !isundefined(shadow) -> shadow <= SHADOW_LIMIT;

invariant "a core idles beside a runnable host context for one cycle at most"
  idle_wait <= IDLE_LIMIT;

liveness "every job can complete"
  forall j: job_t do jobs[j].state = J_FREE end;

liveness "every drain can end"
  !draining;

cover "a host load cancels a background load"
  exists k: ctx_t do cancel_pulse.valid & ctx[k].state = C_RUNNING end;

cover "a host job preempts a background job"
  exists k: ctx_t do ctx[k].state = C_SUSPENDED & !host_of(ctx[k].job) end;

cover "a protected core suspends a host job for its background job"
  protect & exists k: ctx_t do ctx[k].state = C_SUSPENDED & host_of(ctx[k].job) end;

cover "a core credit at its upper limit"
  core_credit = CORE_LIMIT;

cover "a host launch waits for a kept background load"
  taken.valid & host_of(taken.job) & loading.valid & !host_of(loading.job)
  & marked[loading.job] & !loading.cancelling;

cover "a stopped load waits for the column on offer"
  loading.valid & loading.cancelling & loading.offered;

cover "a drain meets a launch in the dispatch queue"
  draining & queue[0].valid;

cover "a drain meets a loaded host context beside a running background one"
  draining & exists k: ctx_t do
    ctx[k].state = C_LOADED & host_of(ctx[k].job) & ctx[1 - k].state = C_RUNNING
  end;
