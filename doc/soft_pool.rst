Kyllini-LDPC soft pool
======================

The soft pool is two layered min-sum cores with two resident contexts each. This section fixes how
jobs are placed on them, when a host job preempts a background one, and the start bound of an
escalated host job. The scheduler (``kyl_sched``), the LLR generator (``kyl_llr_gen``) and the two
soft cores implement these rules, and the soft-pool tests of the ``top_sched`` and ``top_drain``
suites check them at the block's ports.

Contexts
--------

Each context has its own posterior, message and schedule-cache memories, so a switch between the
two contexts of a core costs no cycle and a suspended job resumes bit-exactly. A core holds at most
one background context, so its other context can always load host work. A job that is loading into
a context, or suspended in one, belongs to that core and context. It takes part in no election and
only its own core resumes it. Class masks apply to elections only, so a mask swap never strands a
suspended job.

The scheduler counts a context as taken from the cycle after its dispatch until the context is free
again. Three signals cover that time without a gap: the scheduler's own record of the dispatch,
kept until the generator's ``pending`` or the core's ``ctx_state`` shows the job, then the
generator's ``pending`` until the load's last beat, then ``ctx_state`` until it returns to free.
The record also holds the job and whether it is host work. Once the core shows the context, its
``ctx_job`` and ``ctx_host`` are used instead. ``dispatch_pending`` of a soft core is high while
the record of one of its contexts is held.

A core switches between contexts only at a preemption point: the end of an iteration, and the start
of the count pass that follows the last iteration. When a host context is loading at a preemption
point of a background job that must yield, the core waits for the load to finish instead of running
another background iteration. A host context whose load ends while the background job beside it must
yield runs from the next preemption point, so it can stay loaded for as little as one cycle.

Share credit
------------

The scheduler keeps a signed credit C in units of 1/256 iteration. Let s be the soft share of the
scheduling table (0 to 255, in 256ths) and W its credit window in iterations.

* Every host iteration completed while an eligible background job waits for the soft pool adds s.
* Every background iteration completed subtracts 256 − s.
* C is held within −256 · W and 256 · W.

An iteration is counted from its ``iteration_done`` pulse and changes C two cycles later. A host
iteration adds s when a background job was soft-eligible, and not yet dispatched, in the cycle
before the pulse. The limits are applied every cycle, so a smaller window or a window of 0 takes
effect at once. C is 0 after reset.

While C is positive, a background winner takes a free soft context ahead of a host winner, so the
host-count rule of the hard pool does not apply to the soft pool then. While C is zero or negative,
a host winner takes a free context first, and a core whose mask allows host work takes no
background job while a host job is soft-eligible. Among the background classes the winner is chosen
by class weight plus age, as on the hard pool.

While C is positive the background context of at most one core is protected from preemption. When
no core is protected, the protection goes to the lowest-numbered core that runs a background job,
is not draining and has its other context free. The grant is made ahead of the placement of the
same cycle, so the free context of the protected core is the last choice for a host job placed in
that cycle. Were the placement first, a context freed beside a running background job would go to a
host job at once under steady host load, and no background job would ever be protected. The
protection is kept until that job stops running, C falls to zero or below, or the core drains. A
core with host work beside its background job is not given the protection, because that host job
was placed on the promise of a preemption within one iteration. The one exception is a host job
placed in the cycle of the grant on the granted core because no other core had a free context; it
waits as any host job placed beside the protected context does. Every other background context
yields to a host job placed beside it.

Background wait
---------------

The credit bounds the wait of a background job J for the soft pool, from the rise of its
``soft_eligible`` bit to its dispatch, under a steady stream of host soft work. The stream is
steady when a host job is soft-eligible in every cycle of the wait and both soft cores are
enabled, not draining and allow every class.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Symbol
     - Meaning
   * - a
     - background jobs dispatched ahead of J, which are those that come first by key, then by
       lower id, while both wait. Two waiting jobs age alike, so a job that becomes eligible after
       J comes first only when its weight term (``class_weight`` << ``aging_shift``) exceeds that
       of J by more than the cycles between the two rises. A job handed back to the table queues
       again from its new eligibility.
   * - r
     - background jobs in soft contexts when J becomes eligible (at most 2)
   * - I
     - the largest iteration budget of these a + r jobs
   * - b, B
     - the smallest and the largest iteration budget of the decodes that run during the wait
   * - T_cp
     - the count pass, soft count + 8 cycles
   * - T_it, T_llr, T_fill, E
     - as in the start bound below, with T_llr including the 6 cycles of a cancel

For s of 1 to 255 and W of 1 to 255, J is dispatched within

.. code-block:: text

   A   = E + T_p · (ceil((256 · W + 1) / (2 · s)) + (a + r) · I · 128 / min(s, 128))
           + (a + 1) · T_d
   T_p = T_it + (T_cp + T_llr + T_fill + E) / b
   T_d = (B + 1) · T_it + T_cp + T_llr + T_fill + E

cycles. A decode of at least b iterations adds one count pass and at most one wait for a load and
its fill, and a free context is given new work within E, so each core completes an iteration at
least every T_p cycles on average. C is at least −256 · W when J becomes eligible and
every host iteration then adds s, so the first term covers the host iterations that make C
positive. From then on each background iteration is paid for by (256 − s) / s host iterations, so
background work receives s / 256 of the iterations of both cores. It never receives more than one
core's worth, because the background context of the unprotected core yields to the host job
placed beside it. At most a + r jobs run background iterations before J is dispatched, each up to
I of them, which is the second term. The last term adds, for J and for each job dispatched ahead
of it, the wait for a free context on a core without background work, the count pass of the job
that leaves and the load that follows. A context on such a core is freed at the latest when its
host decode ends.

A also assumes that no credit is cut at the upper limit. While C is positive, credit grows only
when no background context can run, and that lasts until a host decode ends on one of the cores,
so A is stated for windows of at least B · min(s, 128) / 128 iterations. The phases are added one
after the other, so A is not tight. The credit term also gives a lower bound: when C was at
−256 · W at the rise of J, J is not dispatched before floor(256 · W / s) + 1 host iterations have
completed.

With the default scheduling table (share 64, window 16, aging shift 4, weights of 0) a counts the
background jobs that became soft-eligible before J, or in the same cycle with a lower id. On the
production profile (T_it = 760, T_cp = 581, T_llr = 241, T_fill = 404, E = 240), with background
budgets of 30 and host budgets of 1 to 30, A is 365,844 cycles (0.92 ms at 400 MHz) for a = 0
and r = 2, and 98,724 cycles when no background job holds a context. Each job ahead adds 158,586
cycles. The window of 16 covers host budgets of up to 30 at the default share.

A share of 0 gives background work no credit. C then stays at or below zero once any credit left
from an earlier table is spent, and a background job is dispatched to a core whose mask allows
host work only in a cycle in which no host job is soft-eligible. Under a steady stream of host soft
work it waits without bound. A window of 0 holds C at 0 and has the same effect.

Placement
---------

A host winner is placed on a core that has a free context, chosen in this order: an idle core, then
a core whose background context is not protected, then a core that holds only host work, then the
protected core. Ties go to the lower core number. A host job beside an unprotected background
context starts within one iteration, beside host work it waits for that job to finish, and beside
the protected context it waits for the credit to run out or the background job to end. A host job
is therefore never placed beside the protected context while another core has a free context. A
background winner is placed on a core that has no background context and a free context, lowest
number first. The job goes to the lower-numbered free context of the core. A core takes no job when
its ``core_enabled`` is low or it is draining.

While a host context is placed, loading or loaded beside a background context that is not
protected, the scheduler requests a switch of that core to the host context in every cycle. The
core takes the request once the host context is loading, so a core that is free at that point
waits for the host load instead of starting the background job. A switch withheld because of the
protection is requested as soon as the protection ends.

Two host contexts of one core run in the order of their placement. The generator serves host loads
oldest first, so the host loads of a core begin in that order and the core takes the order from
them. A free core therefore waits for the load and schedule-cache fill of the host context placed
first, even when the one placed later hits in its cache and could start sooner.

Loads
-----

The LLR generator runs one load at a time and serves host loads first. A host launch that finds it
streaming a background load cancels that load: the core's background context is invalidated and the
job goes back to the table as eligible, to restart later from its channel LLRs. A host launch that
finds a host load streaming waits for it. Schedule-cache fills of host soft contexts take the fill
bus ahead of every other fill when the current fill ends. The profile store keeps four soft-list
entries per word, so the production profile's soft list of 573 circulants fills in 2 + 144 cycles.

Drains
------

Draining a soft core stops its elections. A running host job finishes on the core. A host context
that is loading or loaded but not running also stays, takes over at the next preemption point and
finishes there, because sending it back to the table would restart its load on the other core and
can break the start bound. A running background job stops at its next preemption point and goes back
to the table, and so does every background context that is not running. Each such context is first
invalidated, cancelling any load into it, and only then is its job handed back, to restart on another
core from its channel LLRs with its iteration count reset. When no context holds work the core goes
offline and raises the drain interrupt.

The scheduler sends a yield for a background context that is loaded, running or suspended, and a
cancel request to the generator for one that is queued or loading. It repeats the request while the
context still holds the job, because a launch still queued in the job table is not yet known to
the generator. The yields of one core alternate between its two contexts, and the cancel requests
rotate over all four. A context whose job is marked for abort
is sent away in the same way, host work included, and the job table completes the job as aborted
when it comes back.

Start bound
-----------

Let T_it be the iteration length of the background job that the host job waits for, T_llr the host
load from its launch to the core taking its last column, T_fill the host schedule-cache fill
(2 + ceil(soft_count / 4) words, plus the rest of a fill already on the bus, at most 2 + 256 words)
and E the election and placement latency.
The first preemption point of the background job comes at most T_it after the host job is placed,
and the core then waits for the load and fill of the host context. An escalated host job therefore
starts within

   B = E + max(T_it, T_llr, T_fill)

cycles of becoming eligible, because it is placed beside an unprotected background context or on an
idle core, and at most one core is protected.

The bound needs such a place when the job leaves the election trees. It does not hold while the
host jobs ahead of the job in the election order (earlier deadline first), the job included,
outnumber the enabled soft cores that are not draining and hold no host work, less the protected
core, because the job then waits for a whole host decode and no placement rule shortens that wait.
While no soft core that may take host work is enabled and not draining, no host job is placed, and
the bound of a job that is eligible in that time counts from the cycle in which such a core is
enabled again.

A one-sense load is bound by its nb columns at one per cycle and a soft-attempt load at Z = 256 by
its 3 · ceil(N / 512) sense-buffer words at one per cycle. On the production profile T_llr is 158
cycles for one sensing and 235 for the soft attempt, and up to 6 cycles more when the generator must
first cancel a background load (Kyllini-LDPC LLR generator, section Load times). T_llr counts one
read per cycle on the generator's sense-buffer port, and every cycle that a soft-attempt read waits
for its bank adds one.

E counts from the cycle in which the job becomes soft-eligible to the cycle in which its launch
reaches the generator. The election trees take 4 cycles and the placement is made in the cycle in
which the winner leaves them. Each host dispatch ahead of the job adds at most 5 cycles, because
the dispatched job leaves the trees 4 cycles after its eligibility falls, and each background
dispatch ahead of it adds 1. With positive credit at most one background dispatch per core goes
ahead. The rest of E is the job table's dispatch queue and launch.

For the production profile T_it stays under 760 cycles, T_llr under 245 and T_fill under 404, so B
stays under 1,000 with E up to 240 cycles. A profile whose iteration length exceeds
1,000 − E cycles cannot meet the bound by preemption at iteration boundaries, so the bound is
stated for the production profile.
