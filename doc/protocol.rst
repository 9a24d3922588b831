Kyllini-LDPC soft pool protocol
===============================

Bank swaps, core drains and soft-core preemption act on the same jobs and caches from different
units. This section fixes the rules between them. They are checked by the protocol model
``soft_pool`` and the cycle model ``soft_pipeline`` in ``dv/rumur``, which ``make model`` runs.

Model
-----

The model holds two jobs, one profile with two banks, and two soft cores of two contexts each,
which is the smallest size at which two elections, a load and a swap meet. Its units are the job
table, the configuration manager with the profile store, the LLR generator and the soft cores.
Each unit changes its own state in one step. Results and returned jobs travel to the job table,
and fills travel from the profile store to a context, as messages that can be delayed without bound
and overtake one another. Each context requests its fill on its own line, and the store answers the
waiting requests in any order. One step of the model takes the answer of a fill and all its words,
so a core takes one fill at a time. The answer changes nothing that another unit reads, so an answer
taken at the start of its words leaves out no order of the other steps. A context freed while its
request waits may drop it in a step of its own, or keep it, which stands for a fill answered before
the context was freed. A message that its receiver does not expect in its present state is an
error.

Firmware can at any time submit a free job of either class, write the bank that is not current
while its reference count is zero, commit the other bank, drain a core, and enable an offline core
again.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ownership
     - a held job is on exactly one context or in exactly one message to the job table, so it is
       never decoded twice and never lost
   * - one background context
     - a soft core holds at most one background job
   * - one running context
     - a soft core decodes at most one context at a time
   * - no mixed banks
     - every decode step runs with a complete schedule cache of its job's bank, filled after the
       last write of that bank
   * - reference counts
     - the count of each bank equals the live jobs bound to it, and a bank is never written while
       a live job is bound to it
   * - host cancels
     - a job is cancelled for a host load at most once between two finished loads of it
   * - progress
     - from every state all jobs can complete, and every drain can reach offline

Rules
-----

The model passes with the following rules, which the units must keep. Rule 7 is not in the model,
which leaves aborts out (section Limits), and the scheduler testbench and the abort tests of the
``top_drain`` suite cover it.

#. A job that is loading into a context or suspended in one belongs to that context. It takes part
   in no election and is resumed only by its own core, whatever the class masks say. This holds
   for a host job that a protected core suspends for its background job as it does for a
   background job.
#. A soft core holds at most one background context, so its other context is free for host work.
#. The LLR generator marks a job when a background load of it ends cancelled, for a host load or
   by a drain, and clears the mark when a load of the job finishes. A host load that finds the
   generator loading a background job that is not marked cancels that load, empties the context
   and returns the background job to the job table in the same cycle. The load of a marked job is
   kept. A host load waits for it, and a drain still cancels it.
#. A draining core keeps its host contexts. A host context that is loading, loaded or suspended
   runs at the next preemption point and finishes on that core. Every background context is invalidated, which
   cancels a load into it, and only then is its job returned. A draining core never starts or
   resumes a background context.
#. Each context requests its fill on its own line, also while the other context's fill waits or
   streams. A core takes the words of one fill at a time, those of the fill answered last, because
   fill words name the core and not the context, so the store streams one fill of a core at a
   time. A context whose fill is outstanding takes no election. A context freed while its request
   is unanswered drops the request, and its cache is then empty. A fill answered before the
   context was freed streams into its cache, and a fill whose tag a commit dropped meanwhile is
   discarded.
#. A commit drops the schedule caches tagged with the committed profile and bank only when that
   bank was written since it was last current. A commit back to an unchanged bank drops nothing,
   because that bank can have live jobs, and one of them can be decoding with its cache.
#. A context that holds an aborted job is cancelled like a drained background context, or stopped
   at its next preemption point when it runs. A job that comes back to the table after its abort
   completes.

The model keeps no generation numbers. The reference counts and the commit drop alone keep every
decode on the content of its own bank, so the 8-bit generation of the interface is a second guard,
and its wrap is harmless.

Either context of a core may run at any preemption point in the model: a host context may preempt
a background one, and a protected core may go back from a host context to its background context.
Each of the rules 1, 3, 4 and 6 can be taken back by a constant of the model, and ``make model``
checks that each such variant ends in a counterexample. Of rule 5, the model takes the words of a
fill as one step. That the profile store streams one fill at a time and the schedule cache gives
the words to the context answered last is proved by ``fill_order`` and ``soft_fill_lines``
(Kyllini-LDPC formal proofs).

.. list-table::
   :header-rows: 1

   * - Variant
     - Counterexample
   * - ``SUSPENDED_ELIGIBLE``
     - a preempted background job counts as eligible while its context still holds it, so a
       second core can elect it (ownership fails)
   * - ``SUSPENDED_HOST_ELIGIBLE``
     - a host job suspended by a protected core for its background job counts as eligible, so
       the other core elects it while the first still holds it (ownership fails)
   * - ``HAND_BACK_BEFORE_CANCEL``
     - a drain returns a background job whose load is still running, and the load later
       completes into the emptied context (the LLR generator loads a context that is not loading)
   * - ``DROP_ON_EVERY_COMMIT``
     - a job bound to bank 0 is decoding, firmware writes bank 1, commits it and commits back to
       bank 0, and the second commit drops the cache under the running decode
   * - ``DRAIN_HOLDS_HOST``
     - a draining core keeps a loaded host context but never runs it, so the host job never
       completes and the drain never ends (progress fails)
   * - ``HOST_CANCELS_KEPT_LOAD``
     - a host load also cancels a kept load, so a background job is cancelled for a host load,
       elected again and cancelled for the next host load before any load of it finishes (host
       cancels fails)

Pipeline model
--------------

The model ``soft_pipeline`` follows one soft core, its two contexts, the LLR generator and the
job table cycle by cycle, with two jobs. One rule is one clock cycle: every unit reads the
registers as they were at the start of the cycle and writes its own at the end, and the inputs of
the cycle (firmware, the election's next winner, preemption points, the end of a decode, the load
handshake, the table's ready for returns, the generator's ready for launches, the sign of the pool
credit, the protection of the other core and whether the core's class mask allows background work)
are chosen freely. It has only the stalls and
bypasses that the soft-pool sections state:

* The scheduler registers its winner and dispatches it in a later cycle only if the job is still
  soft-eligible in that cycle. The job table takes every dispatch into its queue and clears the
  job's eligibility at the end of that cycle.
* The job table offers the head of its queue on the launch port some cycles later, and the
  generator takes every launch in the cycle it is offered. It holds one launch waiting and one
  load, and ``pending`` of a context is high from the cycle after its launch is taken to the cycle
  after the core took the last column, or to the cycle after the return handshake of a cancelled
  load or dropped launch.
* The scheduler's own pending bit of a context, which it exports as ``dispatch_pending``, is set
  at the dispatch and stays set until the scheduler sees ``pending`` or a context state other than
  free.
* A host launch taken while a background load runs stops that load unless the load is kept, and
  a host launch waits for a kept or a host load. A load is kept when its job is marked. The
  generator marks a job when a background load of it ends cancelled and clears the mark when the
  core takes the last column of a load of it. A launch that a cancel request drops while it waits
  in the generator started no load and leaves the mark alone. A stopped load first lets the core
  take a column already on offer, then pulses ``cancel_valid`` to the core if the core took any
  column, and the job is offered on the generator's return in the next cycle. A launch that has
  sent no column is dropped and returned at once. When the column on offer is the last one the
  load is complete and the stop is ignored, so the context is handed back by a yield and never by
  both a yield and a return.
* A soft core applies a cancel of a context ahead of a switch to it or a yield of it in the same
  cycle.
* The scheduler starts a loaded context when none runs, switches to a host context at the next
  preemption point of a running background one, and on a draining core yields every background
  context that has loaded and repeats a cancel request for every background context that is
  loading or pending. A yield of a context that is loaded or suspended hands its job back at once,
  because such a context has no preemption point of its own.
* The configuration manager takes a draining core offline in the first cycle in which all its
  contexts are free and neither ``dispatch_pending`` nor ``pending`` is set.
* The core is protected from the cycle after one in which the pool credit is positive, it holds a
  runnable background context, it is not draining, and the other core is not protected or the
  share is above 128. Its core credit steps at each preemption point by the target for a host
  iteration beside a runnable background context, the first one included, and down by the rest
  for a background iteration, within its limits. The scheduler names the background context for
  the next preemption point while the core is protected, the pool credit is positive, the
  background context is runnable and the core credit after the running pass is positive, and the
  host context otherwise, and it starts the host context of an idle core first unless that choice
  names the background context.

Without the last two rules the model finds a background job handed back twice: a drain stops its
load as the core takes the last column, the scheduler yields the loaded context, and the
generator also pulses the cancel and returns the job. The soft-pool sections did not say which
wins, so the rules above were written into this section and the race is driven by
``test_drain_at_end_of_load``.

Its properties are ownership as above (a dispatched job is in exactly one queue entry, launch,
context or return), one background and one running context, no load into a context that is not
free, no dispatch into a context that holds or expects a job, an offline core holding nothing,
progress of jobs and drains, and three properties of the share:

* a runnable host context waits for at most 3 background passes in a row (the core credit holds
  at most one iteration's worth, which pays for two, and the request made in the cycle before a
  preemption point can add one),
* while the core must be protected, the credit counted as the specification counts it, from the
  core credit of the first such cycle and with every host iteration included, stays at or below
  5 (one iteration's worth plus the host pass chosen before the protection took effect),
* a core with a runnable host context idles for at most one cycle.
* a core whose class mask allows no background class is neither granted nor keeps protection.

Each constant below takes back one stated stall, bypass or rule and must end in a counterexample.

.. list-table::
   :header-rows: 1

   * - Variant
     - Counterexample
   * - ``STALE_WINNER``
     - the registered winner is dispatched without the eligibility check, one cycle after the
       same job was dispatched, so it is dispatched twice
   * - ``DISPATCH_PENDING_ONE_CYCLE``
     - the scheduler's pending bit lasts one cycle; while the launch waits in the table's queue
       for the generator, a drain finds the core idle with nothing pending and takes it offline,
       and the launch is still on its way to the offline core
   * - ``PENDING_AT_FIRST_BEAT``
     - the generator reports a context pending only from its first column, so between the take
       and the first column neither the scheduler nor the configuration manager sees the launch;
       the run reaches a state from which a job can no longer complete (progress fails)
   * - ``RETURN_BEFORE_CANCEL``
     - a cancelled job is offered to the table in the same cycle as the cancel pulse, so for one
       cycle it is both in the return and in the context (ownership fails)
   * - ``CHOICE_BY_POOL_CREDIT``
     - a protected core chooses its background context whenever the pool credit is positive, and
       a host job beside it waits for as long as the pool credit stays positive, which the other
       core's host work can keep up (the host wait fails)
   * - ``FIRST_HOST_ITERATION_FREE``
     - the first iteration of a host context leaves the core credit alone; host jobs that end
       after one iteration then never raise it, and host work takes every other pass of a
       protected core (the host part fails)
   * - ``LOADING_BACKGROUND_RUNNABLE``
     - a background context that is still loading counts as runnable, so a protected core with
       a loaded host context names the loading background context and idles (the idle bound
       fails)
   * - ``PROTECT_ONE_ABOVE_HALF``
     - a core is not protected while the other one is, whatever the share, so above 128 the
       second core gives every pass to host work (the host part fails)
   * - ``MASK_KEEPS_PROTECTION``
     - a core keeps and is granted protection while its class mask allows no background class, so
       a background context that must yield to host work stays protected (the protection check
       fails)

Results
-------

Every model and variant was run by ``dv/rumur/run_model.sh``, which ``make model`` calls, on two
threads of a shared machine at a load of 6 to 8 on its 8 cores. The times are those the checker
reports, without the few seconds of the C compile. The last run of the protocol model with a
fill line per context, made with the limit raised to 900 s, passed as a whole in 22 min 40 s,
with every variant ending in its counterexample. ``make model`` keeps each run to 300 s
(``RUMUR_TIMEOUT``), and the protocol model and its ``DRAIN_HOLDS_HOST`` variant now take seven
and eight and a half minutes, so ``make model`` fails on them until the model is cut down.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - States
     - Time
   * - ``soft_pool``
     - no error, every cover point reached
     - 6,237,629
     - 426 s
   * - ``soft_pool`` variants other than ``DRAIN_HOLDS_HOST``
     - counterexample
     - 75 to 76,976
     - 2 s or less
   * - ``soft_pool`` with ``DRAIN_HOLDS_HOST``
     - counterexample (progress, found after the whole state space)
     - 6,237,629
     - 508 s
   * - ``soft_pipeline``
     - no error, every cover point reached
     - 21,902
     - 131 s
   * - ``soft_pipeline`` variants other than ``PENDING_AT_FIRST_BEAT``
     - counterexample
     - 100 to 20,730
     - 32 s or less
   * - ``soft_pipeline`` with ``PENDING_AT_FIRST_BEAT``
     - counterexample (progress, found after the whole state space)
     - 23,323
     - 160 s

With one fill per core, the protocol model had 2,274,987 states and took 123 s. A fill line per
context lets a context be elected and request its fill while the other context's fill is
outstanding, the two fills of a core arrive in either order, and a freed context can drop its
request, which gives the larger state space. Three new cover points reach both contexts of a core
waiting for their fills, a context freed while its fill request waits, and a host context's fill
waiting beside the fill of a background context of the same core.

Limits
------

The protocol model leaves out class masks and generation tags in the caches: with both it passed
10 million states without an error but did not finish within five minutes. Masks only gate
elections, and rule 1 keeps them away from held jobs. It also leaves out the hard pool, the
soft-pool credits and the protection of background contexts (a running background job may or may
not yield to a host context at any boundary, and a running host job may or may not yield to its
core's background context, which covers every protected set and credit), iteration counts,
aborts, the LLR-map and retry-table banks (which follow the profile rules), the word-by-word timing
of loads and fills, and the enabling of a core while it drains. Aborts were in the model until
host jobs could be suspended; with both it ran past five minutes on a loaded machine, and aborts,
which take the drain path for the context that holds the job, were taken out. Enabling a draining core only ends its
drain early, and leaving it out makes the progress property for drains strong: a drain must reach
offline without help. The drain cancelled by an enable is left to the top-level tests.

A form of the protocol model in which the store's answer is a step of its own, so that a core
streams one fill at a time and gives its words to the context answered last, passed 24,792,986
states without an error and reached the nine cover points that it had, without those of fills,
in 1,658 s on two threads. That run predates the drop of a freed context's request. It is not
part of ``make model`` for its run time, and the one-step fill keeps every order of the other
steps, as the section Model says.

The protocol model starts a load in the election itself. A host election that finds a kept load
is therefore not enabled until that load ends, where the design places the host job and queues
its launch behind the load, as the pipeline model does. Without aborts a job ends only after a
load of it has finished, so no mark outlives its job in the model.

The pipeline model has one soft core and no banks, fills, masks or aborts, and its load is one
column or more with no fixed length. Its jobs of both classes enter from firmware with no hard
step, so the ladder, the slots and the sense data are left out. It shows that the stated stalls
and bypasses keep ownership at cycle level for one core. Two cores share the generator's priority
rule, which the protocol model covers. The pipeline model keeps the marks, so a host launch waits
behind a kept load at cycle level, and leaves the count of host cancels to the protocol model.

For the share, the pool credit enters as its sign and the other core as its protection and the
share's side of 128, both chosen freely in every cycle, so the model covers every credit and
every state of the other core but measures no share. The core credit counts in thirds of an
iteration with a target of two thirds, the smallest size at which a host iteration is always
followed by a background one. Every pass is an iteration, so the count pass and its preemption
point are left out, and the credit steps at the preemption point itself, where the design steps
it two cycles after the iteration pulse. A preemption point comes at the earliest two cycles
after its pass starts, which stands for the design's passes being longer than the four cycles
from a pulse to the choice that uses it. The core takes the switch request of the cycle before a
preemption point and keeps none from earlier cycles, where the design's core keeps the last one.
The delivered share and the bounds in cycles are left to the scheduler testbench and the
top-level tests.

Top-level tests
---------------

Each counterexample and each race that the models cover is a test of the ``top_drain`` suite,
except the three cover points of fills, which no test of the table drives yet. Expected values come
from the reference model.

.. list-table::
   :header-rows: 1

   * - Test
     - Counterexample or race
     - Stimulus and expected result
   * - ``test_commit_back_during_soft_decode``
     - ``DROP_ON_EVERY_COMMIT``
     - a job of profile 0 bank 0 decodes on a soft core and others on hard cores; firmware writes
       bank 1, commits it and commits bank 0 again before the decodes end; every job completes
       with the results of bank 0
   * - ``test_drain_loading_background``
     - ``HAND_BACK_BEFORE_CANCEL``
     - a background job loads into soft core 0 when it drains; it completes once, on soft core 1
   * - ``test_drain_loading_host``, ``test_drain_loaded_host_beside_background``
     - ``DRAIN_HOLDS_HOST``
     - a host job loading, or loaded beside a running background job, on the draining core
       finishes there and never becomes soft-eligible again; the core goes offline and raises
       ``DRAIN``
   * - ``test_preempted_job_stays_on_its_core``
     - ``SUSPENDED_ELIGIBLE``
     - a background job on soft core 0 is preempted while soft core 1 is free and allows
       background work; it is never taken by core 1, and a mask commit that forbids background
       work on core 0 while it is suspended does not strand it
   * - ``test_drain_suspended_background``
     - the drain that meets a suspended job
     - the suspended background job restarts on soft core 1, the host job finishes on core 0
   * - ``test_drain_in_dispatch_cycle``
     - ``DISPATCH_PENDING_ONE_CYCLE``, ``PENDING_AT_FIRST_BEAT``
     - soft core 0 is drained in the cycles before a job's first column, measured on a first job,
       so the drain meets the dispatch, the launch in the queue or the load; every job completes
       once, at least one launch already dispatched loads into the draining core, and the core
       takes no work once it reads offline
   * - ``test_drain_at_end_of_load``
     - the double return above
     - soft core 0 is drained 0 to 15 cycles after a background load into it begins, so the stop
       meets the load's columns and its last one; every job completes once
   * - ``test_host_load_cancels_background_load``
     - ``RETURN_BEFORE_CANCEL``
     - host and background soft work arrive together; some background loads are cancelled by
       host loads, and every job completes once
   * - ``test_abort_suspended``
     - abort of a held job
     - a suspended background job is aborted; it completes once, aborted or with the status its
       decode decides, and asks for no re-read
   * - ``test_host_beside_protected_128``, ``test_host_beside_protected_120`` (``top_sched``)
     - ``CHOICE_BY_POOL_CREDIT``, ``SUSPENDED_HOST_ELIGIBLE``
     - soft core 1 allows host work only and is kept busy by it while soft core 0 runs a protected
       background job; a host job placed beside it is suspended for background passes, completes
       once within the bound of Kyllini-LDPC soft pool, section Host progress on a protected core,
       and an abort of it completes and frees its bank
   * - ``test_soft_share_quick_192``, ``test_soft_share_quick_240``,
       ``test_soft_share_quick_255`` (``top_sched``)
     - ``FIRST_HOST_ITERATION_FREE``, ``PROTECT_ONE_ABOVE_HALF``
     - host jobs that converge in their first iteration on both soft cores and a full background
       queue; the background share of soft iterations is within the tolerance of Kyllini-LDPC
       soft pool, section Delivered share
   * - ``test_host_beside_cancelled_load`` (``top_sched``)
     - ``LOADING_BACKGROUND_RUNNABLE``
     - a protected core whose background load is cancelled by a host load, with the pool credit
       positive, runs its host context at once
