-- each constant, set true, takes back one rule of the design and leads to a counterexample
const
  DROP_ON_EVERY_COMMIT: false;
  HAND_BACK_BEFORE_CANCEL: false;
  SUSPENDED_ELIGIBLE: false;
  DRAIN_HOLDS_HOST: false;
  SUSPENDED_HOST_ELIGIBLE: false;
  HOST_CANCELS_KEPT_LOAD: false;

type
  job_t: scalarset(2);
  core_t: scalarset(2);
  ctx_t: scalarset(2);
  bank_t: 0..1;
  count_t: 0..2;
  cancel_count_t: 0..2;

  job_state_t: enum { J_FREE, J_ELIGIBLE, J_HELD };
  ctx_state_t: enum { X_EMPTY, X_LOADING, X_READY, X_RUNNING, X_SUSPENDED };
  cache_state_t: enum { K_INVALID, K_FILLING, K_DROPPING, K_COMPLETE };
  message_kind_t: enum { M_RESULT, M_RETURN };

  job_r: record
    state: job_state_t;
    host: boolean;
    bank: bank_t;
  end;

  ctx_r: record
    state: ctx_state_t;
    job: job_t;
    cache: cache_state_t;
    tag_bank: bank_t;
    stale: boolean;
  end;

  core_r: record
    enabled: boolean;
    draining: boolean;
    ctx: array [ctx_t] of ctx_r;
  end;

  -- a job has at most one message to the table, and a context at most one fill, so each channel
  -- is a slot per sender
  table_message_t: record
    pending: boolean;
    kind: message_kind_t;
  end;

  fill_t: record
    requested: boolean;
    bank: bank_t;
  end;

var
  jobs: array [job_t] of job_r;
  cores: array [core_t] of core_r;
  current: bank_t;
  valid: array [bank_t] of boolean;
  written: array [bank_t] of boolean;
  refs: array [bank_t] of count_t;
  llr_busy: boolean;
  llr_core: core_t;
  llr_ctx: ctx_t;
  to_table: array [job_t] of table_message_t;
  fills: array [core_t] of array [ctx_t] of fill_t;

  -- LLR generator: a job whose background load ended cancelled keeps its next load; the count of
  -- host cancels since the job's last finished load is property state
  marked: array [job_t] of boolean;
  host_cancels: array [job_t] of cancel_count_t;

-- helpers

function holds(c: core_t; x: ctx_t): boolean;
begin
  return cores[c].ctx[x].state != X_EMPTY;
end;

function holders(j: job_t): count_t;
var n: count_t;
begin
  n := 0;
  for c: core_t do
    for x: ctx_t do
      if holds(c, x) & cores[c].ctx[x].job = j then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function live_on(b: bank_t): count_t;
var n: count_t;
begin
  n := 0;
  for j: job_t do
    if jobs[j].state != J_FREE & jobs[j].bank = b then
      n := n + 1;
    end;
  end;
  return n;
end;

function in_flight(j: job_t): count_t;
begin
  return to_table[j].pending ? 1 : 0;
end;

function background_on(c: core_t): count_t;
var n: count_t;
begin
  n := 0;
  for x: ctx_t do
    if holds(c, x) & !jobs[cores[c].ctx[x].job].host then
      n := n + 1;
    end;
  end;
  return n;
end;

function running_on(c: core_t): count_t;
var n: count_t;
begin
  n := 0;
  for x: ctx_t do
    if cores[c].ctx[x].state = X_RUNNING then
      n := n + 1;
    end;
  end;
  return n;
end;

function cache_fits(c: core_t; x: ctx_t): boolean;
var k: ctx_r;
begin
  k := cores[c].ctx[x];
  return k.cache = K_COMPLETE & k.tag_bank = jobs[k.job].bank;
end;

procedure send(kind: message_kind_t; j: job_t);
begin
  assert !to_table[j].pending "second message for one job";
  to_table[j].pending := true;
  to_table[j].kind := kind;
end;

procedure empty_ctx(c: core_t; x: ctx_t);
begin
  cores[c].ctx[x].state := X_EMPTY;
  undefine cores[c].ctx[x].job;
end;

procedure request_fill(c: core_t; x: ctx_t);
begin
  assert !fills[c][x].requested "second fill outstanding on a context";
  cores[c].ctx[x].cache := K_FILLING;
  cores[c].ctx[x].tag_bank := jobs[cores[c].ctx[x].job].bank;
  -- the fill is stale when its bank was written after the bank was last current, or is written
  -- before the fill arrives
  cores[c].ctx[x].stale := written[jobs[cores[c].ctx[x].job].bank];
  fills[c][x].requested := true;
  fills[c][x].bank := jobs[cores[c].ctx[x].job].bank;
end;

procedure cancel_load();
begin
  llr_busy := false;
  undefine llr_core;
  undefine llr_ctx;
end;

-- a load is kept when its job was marked at the launch, and the mark holds until the load ends
function kept_load(): boolean;
begin
  return llr_busy & marked[cores[llr_core].ctx[llr_ctx].job];
end;

procedure check_decode(c: core_t; x: ctx_t);
begin
  assert cache_fits(c, x) "decode without a complete cache of the job's bank";
  assert !cores[c].ctx[x].stale "decode with a schedule of another bank content";
end;

-- start state

startstate
begin
  for j: job_t do
    to_table[j].pending := false;
    undefine to_table[j].kind;
    jobs[j].state := J_FREE;
    undefine jobs[j].host;
    undefine jobs[j].bank;
    marked[j] := false;
    host_cancels[j] := 0;
  end;
  for c: core_t do
    cores[c].enabled := true;
    cores[c].draining := false;
    for x: ctx_t do
      fills[c][x].requested := false;
      undefine fills[c][x].bank;
      cores[c].ctx[x].state := X_EMPTY;
      undefine cores[c].ctx[x].job;
      cores[c].ctx[x].cache := K_INVALID;
      undefine cores[c].ctx[x].tag_bank;
      cores[c].ctx[x].stale := false;
    end;
  end;
  current := 0;
  valid[0] := true;
  valid[1] := false;
  written[0] := false;
  written[1] := false;
  refs[0] := 0;
  refs[1] := 0;
  llr_busy := false;
  undefine llr_core;
  undefine llr_ctx;
end;

-- firmware and the configuration manager

ruleset j: job_t; host: boolean do
  rule "submit"
    jobs[j].state = J_FREE & valid[current]
  ==>
    jobs[j].state := J_ELIGIBLE;
    jobs[j].host := host;
    jobs[j].bank := current;
    refs[current] := refs[current] + 1;
  end;
end;

ruleset b: bank_t do
  rule "table write"
    b != current & refs[b] = 0 & !written[b]
  ==>
    for j: job_t do
      assert jobs[j].state = J_FREE | jobs[j].bank != b "bank rewritten under a live job";
    end;
    written[b] := true;
    valid[b] := false;
    for c: core_t do
      for x: ctx_t do
        if cores[c].ctx[x].cache != K_INVALID & cores[c].ctx[x].tag_bank = b then
          cores[c].ctx[x].stale := true;
        end;
      end;
    end;
  end;
end;

rule "commit"
  valid[1 - current] | written[1 - current]
==>
  current := 1 - current;
  valid[current] := true;
  -- a commit drops the caches of its bank only when the bank was rewritten, because a commit back
  -- to an unchanged bank may meet a running decode of that bank
  if written[current] | DROP_ON_EVERY_COMMIT then
    for c: core_t do
      for x: ctx_t do
        if cores[c].ctx[x].cache != K_INVALID & cores[c].ctx[x].tag_bank = current then
          if cores[c].ctx[x].cache = K_COMPLETE then
            cores[c].ctx[x].cache := K_INVALID;
            undefine cores[c].ctx[x].tag_bank;
            cores[c].ctx[x].stale := false;
          elsif cores[c].ctx[x].cache = K_FILLING then
            cores[c].ctx[x].cache := K_DROPPING;
          end;
        end;
      end;
    end;
  end;
  written[current] := false;
end;

ruleset c: core_t do
  rule "drain"
    cores[c].enabled
  ==>
    cores[c].enabled := false;
    cores[c].draining := true;
  end;

  -- enabling a draining core only ends its drain early, so the model enables offline cores alone
  -- and every drain has to reach offline by itself
  rule "enable"
    !cores[c].enabled & !cores[c].draining
  ==>
    cores[c].enabled := true;
    cores[c].draining := false;
  end;

  rule "offline"
    cores[c].draining & forall x: ctx_t do !holds(c, x) end
  ==>
    cores[c].draining := false;
  end;
end;

-- soft election and the LLR generator

ruleset c: core_t; x: ctx_t; j: job_t do
  rule "soft election"
    cores[c].enabled & !cores[c].draining & !holds(c, x)
    & cores[c].ctx[x].cache != K_FILLING & cores[c].ctx[x].cache != K_DROPPING
    & jobs[j].state = J_ELIGIBLE
    & (jobs[j].host | background_on(c) = 0)
    & (!llr_busy
       | (jobs[j].host & !jobs[cores[llr_core].ctx[llr_ctx].job].host
          & (!kept_load() | HOST_CANCELS_KEPT_LOAD)))
  ==>
    -- a host load cancels a background load that is not kept and sends that job back; a host
    -- election that finds a kept load is not enabled, which stands for the host load waiting
    if llr_busy then
      alias victim: cores[llr_core].ctx[llr_ctx].job do
        marked[victim] := true;
        if host_cancels[victim] < 2 then
          host_cancels[victim] := host_cancels[victim] + 1;
        end;
      end;
      send(M_RETURN, cores[llr_core].ctx[llr_ctx].job);
      empty_ctx(llr_core, llr_ctx);
      cancel_load();
    end;
    jobs[j].state := J_HELD;
    cores[c].ctx[x].state := X_LOADING;
    cores[c].ctx[x].job := j;
    if !cache_fits(c, x) then
      request_fill(c, x);
    end;
    llr_busy := true;
    llr_core := c;
    llr_ctx := x;
  end;
end;

rule "load done"
  llr_busy
==>
  assert cores[llr_core].ctx[llr_ctx].state = X_LOADING "load into a context that is not loading";
  marked[cores[llr_core].ctx[llr_ctx].job] := false;
  host_cancels[cores[llr_core].ctx[llr_ctx].job] := 0;
  cores[llr_core].ctx[llr_ctx].state := X_READY;
  cancel_load();
end;

-- profile store fills: each context requests on its own line and the store answers the lines in
-- any order. One step takes the answer and every word of the fill, so a core takes one fill at a
-- time. An answer changes nothing that another unit reads, so taking it only at the start of its
-- words leaves out no order of the other steps.

ruleset c: core_t; x: ctx_t do
  rule "fill arrives"
    fills[c][x].requested
  ==>
    alias f: fills[c][x]; k: cores[c].ctx[x] do
      if k.cache = K_FILLING then
        assert k.tag_bank = f.bank "fill of another bank";
        k.cache := K_COMPLETE;
      elsif k.cache = K_DROPPING then
        k.cache := K_INVALID;
        undefine k.tag_bank;
        k.stale := false;
      else
        error "fill for a context that expects none";
      end;
      f.requested := false;
      undefine f.bank;
    end;
  end;

  -- A freed context drops a request that is not yet answered, and its cache is then empty. The
  -- model may also keep the request, which stands for a fill answered before the context was
  -- freed.
  rule "fill dropped"
    fills[c][x].requested & !holds(c, x)
  ==>
    fills[c][x].requested := false;
    undefine fills[c][x].bank;
    cores[c].ctx[x].cache := K_INVALID;
    undefine cores[c].ctx[x].tag_bank;
    cores[c].ctx[x].stale := false;
  end;
end;

-- soft cores

ruleset c: core_t; x: ctx_t do
  rule "refill"
    (cores[c].ctx[x].state = X_READY | cores[c].ctx[x].state = X_SUSPENDED)
    & cores[c].ctx[x].cache = K_INVALID
  ==>
    request_fill(c, x);
  end;

  rule "start or resume"
    (cores[c].ctx[x].state = X_READY | cores[c].ctx[x].state = X_SUSPENDED)
    & (!cores[c].draining | (jobs[cores[c].ctx[x].job].host & !DRAIN_HOLDS_HOST))
    & running_on(c) = 0 & cache_fits(c, x)
  ==>
    check_decode(c, x);
    cores[c].ctx[x].state := X_RUNNING;
  end;

  rule "finish"
    cores[c].ctx[x].state = X_RUNNING
  ==>
    check_decode(c, x);
    send(M_RESULT, cores[c].ctx[x].job);
    empty_ctx(c, x);
  end;

  rule "drain stops background"
    cores[c].ctx[x].state = X_RUNNING & cores[c].draining & !jobs[cores[c].ctx[x].job].host
  ==>
    send(M_RETURN, cores[c].ctx[x].job);
    empty_ctx(c, x);
  end;

  -- a host context stays on a draining core and takes over at the next preemption point
  rule "drain invalidates context"
    (cores[c].ctx[x].state = X_LOADING | cores[c].ctx[x].state = X_READY
     | cores[c].ctx[x].state = X_SUSPENDED)
    & cores[c].draining & !jobs[cores[c].ctx[x].job].host
  ==>
    -- the context is invalidated, and its load cancelled, before the job goes back
    if llr_busy & llr_core = c & llr_ctx = x & !HAND_BACK_BEFORE_CANCEL then
      marked[cores[c].ctx[x].job] := true;
      cancel_load();
    end;
    send(M_RETURN, cores[c].ctx[x].job);
    empty_ctx(c, x);
  end;
end;

ruleset c: core_t; x: ctx_t; y: ctx_t do
  rule "preempt at boundary"
    x != y & cores[c].ctx[x].state = X_RUNNING & !jobs[cores[c].ctx[x].job].host
    & (cores[c].ctx[y].state = X_READY | cores[c].ctx[y].state = X_SUSPENDED)
    & jobs[cores[c].ctx[y].job].host & !cores[c].draining & cache_fits(c, y)
  ==>
    check_decode(c, x);
    check_decode(c, y);
    cores[c].ctx[x].state := X_SUSPENDED;
    cores[c].ctx[y].state := X_RUNNING;
    if SUSPENDED_ELIGIBLE then
      jobs[cores[c].ctx[x].job].state := J_ELIGIBLE;
    end;
  end;

  -- a protected core goes back to its background context while the credits allow it; the
  -- credits are left out, so the switch may come at any preemption point
  rule "protected core resumes background"
    x != y & cores[c].ctx[x].state = X_RUNNING & jobs[cores[c].ctx[x].job].host
    & (cores[c].ctx[y].state = X_READY | cores[c].ctx[y].state = X_SUSPENDED)
    & !jobs[cores[c].ctx[y].job].host
    & !cores[c].draining & cache_fits(c, y)
  ==>
    check_decode(c, x);
    check_decode(c, y);
    cores[c].ctx[x].state := X_SUSPENDED;
    cores[c].ctx[y].state := X_RUNNING;
    if SUSPENDED_HOST_ELIGIBLE then
      jobs[cores[c].ctx[x].job].state := J_ELIGIBLE;
    end;
  end;
end;

-- job table

ruleset j: job_t do
  rule "table takes message"
    to_table[j].pending
  ==>
    alias job: jobs[j] do
      assert job.state = J_HELD "message for a job that no core holds";
      if to_table[j].kind = M_RESULT then
        refs[job.bank] := refs[job.bank] - 1;
        job.state := J_FREE;
        undefine job.host;
        undefine job.bank;
      else
        job.state := J_ELIGIBLE;
      end;
    end;
    to_table[j].pending := false;
    undefine to_table[j].kind;
  end;
end;

-- properties

invariant "a held job is on exactly one context or in exactly one message"
  forall j: job_t do
    holders(j) + in_flight(j) = (jobs[j].state = J_HELD ? 1 : 0)
  end;

invariant "at most one background context per core"
  forall c: core_t do background_on(c) <= 1 end;

invariant "at most one running context per core"
  forall c: core_t do running_on(c) <= 1 end;

invariant "a running context has a complete cache of its job's bank"
  forall c: core_t do forall x: ctx_t do
    cores[c].ctx[x].state = X_RUNNING -> (cache_fits(c, x) & !cores[c].ctx[x].stale)
  end end;

invariant "reference counts match the live jobs"
  forall b: bank_t do refs[b] = live_on(b) end;

invariant "a job is cancelled for a host load at most once between two finished loads"
  forall j: job_t do host_cancels[j] <= 1 end;

invariant "the LLR generator loads only a loading context"
  llr_busy -> cores[llr_core].ctx[llr_ctx].state = X_LOADING;

invariant "a context has a fill outstanding exactly when its cache waits for one"
  forall c: core_t do forall x: ctx_t do
    fills[c][x].requested
    = (cores[c].ctx[x].cache = K_FILLING | cores[c].ctx[x].cache = K_DROPPING)
  end end;

liveness "every job can complete"
  forall j: job_t do jobs[j].state = J_FREE end;

liveness "every drain can end"
  forall c: core_t do !cores[c].draining end;

cover "a background job is preempted"
  exists c: core_t do exists x: ctx_t do cores[c].ctx[x].state = X_SUSPENDED end end;

cover "a commit meets a suspended job"
  exists c: core_t do exists x: ctx_t do
    cores[c].ctx[x].state = X_SUSPENDED & jobs[cores[c].ctx[x].job].bank != current
  end end;

cover "a drain meets a suspended job"
  exists c: core_t do exists x: ctx_t do
    cores[c].ctx[x].state = X_SUSPENDED & cores[c].draining
  end end;

cover "a host job waits suspended beside its protected background job"
  exists c: core_t do exists x: ctx_t do
    cores[c].ctx[x].state = X_SUSPENDED & jobs[cores[c].ctx[x].job].host
  end end;

cover "a drain meets a suspended host job"
  exists c: core_t do exists x: ctx_t do
    cores[c].ctx[x].state = X_SUSPENDED & jobs[cores[c].ctx[x].job].host & cores[c].draining
  end end;

cover "a host job takes over on a draining core"
  exists c: core_t do exists x: ctx_t do
    cores[c].ctx[x].state = X_RUNNING & cores[c].draining & jobs[cores[c].ctx[x].job].host
    & exists y: ctx_t do y != x & cores[c].ctx[y].state = X_SUSPENDED end
  end end;

cover "a host load goes on into a draining core"
  exists c: core_t do exists x: ctx_t do
    cores[c].ctx[x].state = X_LOADING & cores[c].draining & jobs[cores[c].ctx[x].job].host
  end end;

cover "a host job waits for a kept background load"
  kept_load() & exists j: job_t do jobs[j].state = J_ELIGIBLE & jobs[j].host end;

cover "a drain meets a kept background load"
  exists c: core_t do exists x: ctx_t do
    cores[c].draining & cores[c].ctx[x].state = X_LOADING & marked[cores[c].ctx[x].job]
  end end;

cover "both contexts of a core wait for their fills"
  exists c: core_t do forall x: ctx_t do fills[c][x].requested end end;

cover "a context is freed while its fill request waits"
  exists c: core_t do exists x: ctx_t do
    fills[c][x].requested & !holds(c, x)
  end end;

cover "a host fill waits beside a background fill"
  exists c: core_t do exists x: ctx_t do exists y: ctx_t do
    x != y & fills[c][x].requested & fills[c][y].requested
    & holds(c, x) & holds(c, y)
    & jobs[cores[c].ctx[x].job].host & !jobs[cores[c].ctx[y].job].host
  end end end;
