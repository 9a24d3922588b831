Kyllini-LDPC soft pool
======================

The soft pool is two layered min-sum cores with two resident contexts each. This section fixes how
jobs are placed on them, when a host job preempts a background one, how a protected core shares
its iterations between a host and a background context, and the start bound of an escalated host
job. The scheduler (``kyl_sched``), the LLR generator (``kyl_llr_gen``) and the two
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

The scheduler counts a context as taken from the cycle after its pick until the context is free
again. The dispatch reaches the job table one cycle after the pick. Three signals cover that time without a gap: the scheduler's own record of the dispatch,
kept until the generator's ``pending`` or the core's ``ctx_state`` shows the job, then the
generator's ``pending`` until the load's last beat, then ``ctx_state`` until it returns to free.
The record also holds the job and whether it is host work. Once the core shows the context, its
``ctx_job`` and ``ctx_host`` are used instead. ``dispatch_pending`` of a soft core is high while
the record of one of its contexts is held.

A core switches between contexts only at a preemption point: the end of an iteration, and the start
of the count pass that follows the last iteration. When a host context is placed or loading at a
preemption point of a background job that must yield, the core waits for the load to finish instead
of running another background iteration, and a core with no running context waits for it in the same
way instead of starting its background context. A host context whose load ends while the background
job beside it must yield runs from the next preemption point, so it can stay loaded for as little as
one cycle.

Share credit
------------

The scheduler keeps a signed pool credit C in units of 1/256 iteration. Let s be the soft share of
the scheduling table (0 to 255, in 256ths) and W its credit window in iterations.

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
background job while a host job is soft-eligible, unless the background winner has reached the age
limit. Among the background classes the winner is chosen by class weight plus age, as on the hard
pool.

Age limit
---------

A background winner is aged when its election key, (``class_weight`` << ``aging_shift``) +
(now − since), has reached the age limit L = 2^18 cycles (262,144, or 0.66 ms at 400 MHz). An
aged winner is placed as if C were positive: it takes a free context of a core that holds no
background context ahead of a host winner, also on a core whose mask allows host work while host
jobs are soft-eligible. While C is zero or negative and the winner of some core that can take one
is aged, the lowest-numbered such core is chosen for the background placement.

The limit is taken on the key rather than on the age, so that every job ahead of a job in the
background order is aged once that job is. With weights of 0 a job is aged after L cycles of
eligibility. A weight term brings the limit forward by its size, and a term of L or more (a weight
of 128 at an aging shift of 11) makes every winner of that class aged at once.

The age limit changes the placement only. It grants no protection and changes neither credit, so a
job placed by it runs by the rules of the section Choice at a preemption point. An unprotected
background context yields to host work beside it and runs whenever no host context is runnable
there.

Protected cores
---------------

A soft core is protectable while it is enabled (``core_enabled``), not draining and its class mask
allows at least one background class. Let Q be the number of protectable cores. While C is
positive the background contexts of up to P cores are protected, where P is the smaller of Q and
the count that the share asks for, which is 1 for a share of 128 or less and 2 above it. A
background context is runnable when it is loaded, running or suspended and its job is not being
sent away by a drain or an abort. A core with no background context, with one that is still
loading, or with one whose load was cancelled has no runnable background context.

A core is granted protection when C is positive, the core is protectable, it holds a runnable
background context and fewer than P cores are protected. Grants go to the lowest-numbered such
core first. A core keeps its protection while C is positive, the core is protectable, it holds a
runnable background context and fewer than P lower-numbered cores keep theirs. A swap that lowers
the share to 128 or less therefore removes the protection of core 1 when both cores had it. The
grant is made ahead of the placement of the same cycle, so the placement sees it. A host context
beside the background context does not prevent the grant.

A core that stops being protectable loses its protection in the cycle in which the new P takes
effect, and the other core, if protectable, can be granted protection in that cycle. The background
context of the core that lost it yields to host work beside it at the next preemption point, like
any unprotected context. Its job stays in the context, because class masks apply to elections only,
runs whenever no host context is runnable beside it, and ends on that core.

The scheduler forms Q in every cycle from the class masks of the current scheduling table,
``core_enabled`` and ``core_draining``. A new share, class mask or core state reaches P, the
set of protectable cores and the steps of D_k one cycle after it reaches the scheduler, and D'_k
one cycle later. A scheduling-table swap under traffic therefore takes effect there one cycle after
the edge that swaps the table, whatever the cores hold at that time. A drain also ends the
protection of its core at once (section Drains).

Each core k also keeps a signed core credit D_k in units of 1/256 iteration, with a target t of its
own iterations for background work. The target is s when P is 2, and min(2 · s, 255) otherwise:

.. list-table::
   :header-rows: 1

   * - Protectable cores Q
     - Share s
     - P
     - Target t
   * - 0
     - 0 to 255
     - 0
     - min(2 · s, 255)
   * - 1
     - 0 to 255
     - 1
     - min(2 · s, 255)
   * - 2
     - 0 to 128
     - 1
     - min(2 · s, 255)
   * - 2
     - 129 to 255
     - 2
     - s

With one protected core, that core carries the whole share of the pool, which is twice the share
of its own iterations. The target is held at 255 so that a host context beside the protected
context always keeps a part of the core. With Q = 1 and a share above 128 the one core that can
take background work cannot carry the share, and background work receives what that core carries,
t = 255 of every 256 of its own iterations (section Delivered share).

The core credit follows the arithmetic of the pool credit over the iterations of its own core:

* Every host iteration of core k completed while core k holds a runnable background context adds t.
* Every background iteration of core k subtracts 256 − t.
* D_k is held within −256 and 256, about one iteration's worth.

The first iteration of a newly loaded host context counts like any other. A host iteration adds t
when core k held a runnable background context in the cycle of its pulse, and D_k changes two
cycles after the pulse. Every core keeps its credit, protected or not, and D_k is 0 after reset.
The count pass is not an iteration and changes neither credit.

Choice at a preemption point
----------------------------

A core that holds a runnable host context and a runnable background context chooses between them
at each preemption point, which is the end of an iteration and the start of the count pass. The
core runs its background context when all of these hold, and its host context otherwise:

* the core is protected,
* C is positive,
* D'_k is positive.

D'_k is the core credit after the step of the pass that ends at the preemption point: D_k plus t
when that pass is a host pass and minus 256 − t when it is a background pass, within the limits
of D_k. The scheduler holds D_k for every pass before the running one, because every pass lasts
longer than the 4 cycles between a pulse and the choice that uses it. The choice at a preemption
point in cycle x is made from C, D_k, the protection and the context states of cycle x − 2. When
the choice names a host context that is placed or still loading, the core waits for its load. It
suspends a running background context at its next preemption point and starts no background
context while nothing runs, also when its background context has just loaded. Two host contexts
beside no background context run in the order of their placement, as before.

A core without a runnable background context runs its host context, whatever the credits. A core
without a runnable host context runs its background context. A core that is not protected runs a
host context that is runnable beside a background one at its next preemption point, so an
unprotected background context yields to a host job loaded beside it.

With the choice above, a protected core with work of both kinds runs background iterations for t
of every 256 of its iterations. From D'_k at or below 0 a host pass is run, and from D'_k above 0
background passes are run until the credit is spent. Once D_k has come within (−(256 − t), t], a
host iteration is always followed by a background one when t is above 128, and a background
iteration by a host one when t is 128 or less. The pipeline model of Kyllini-LDPC soft pool
protocol checks these rules cycle by cycle for one core, with the other core's protection, the
sign of C and whether the core's class mask allows background work as free inputs.

Delivered share
---------------

The delivered share is measured as b / N over a window, where N is the number of decode
iterations that both soft cores complete in the window and b the number of them that are background
iterations (``iteration_done`` with ``iteration_host`` low). Count passes are not counted. The
share is measured under steady load: both cores enabled and not draining, the production profile,
the default scheduling table with only the share and the class masks changed, at least one
background job soft-eligible and not dispatched in every cycle, every background job with a
budget of 30 that does not converge, and a host job soft-eligible in every cycle. Either both cores
allow every class (Q = 2), or one of them allows every class and the other the host class only
(Q = 1).

The expected share e is s / 256 for Q = 2, and t / 512 = min(2 · s, 255) / 512 for Q = 1, where
the one protectable core runs background work for t of every 256 of its iterations and the other
runs none. At a share of 160, 192 or 255 with Q = 1, e is 255 / 512 (0.498).

The window is the 2,048 decode iterations that follow the first 512 decode iterations after the
share or the mask takes effect. With host jobs of budget 30 that do not converge, b / N is within
0.05 of e at every share. With host jobs that converge in their first iteration, b / N is within
0.05 of e for Q = 2 and a share above 128, and for Q = 1 and a share above 64 (t above 128). In
the other cases b / N is at least e − 0.05, because a core whose background context is unprotected,
or whose target is 128 or less, runs that context in the gap between two host jobs.

The tolerance is derived as follows. From the rules above, for each core k over the window,
256 · b_k = t · N_k − t · f_k − ΔD_k − U_k + V_k, where f_k counts host iterations run with no
runnable background context beside them, ΔD_k is the change of D_k (at most 512 in size), and U_k
and V_k are what the upper and lower limits of D_k cut off. A pass chosen by the credit never
meets a limit. Apart from f_k, a core runs a pass against its credit only when the other kind of
context is not runnable or C is not positive, and only such a pass can meet a limit of D_k. Each
such pass moves 256 · b_k by at most 256. In the steady load a context that ends is followed by a
new one of its kind within E + T_llr, so each job that ends on a core gives at most
g = 1 + floor((E + T_llr) / T_it) such passes, counted with the shortest pass. On the production
profile, with E = 240, T_llr = 707 and the measured iteration of 659 cycles (Kyllini-LDPC soft
core, section Cycle counts), g = 1 + floor(947 / 659) = 2. Every job
runs at least 30 iterations, so at most N / 30 + 4 jobs end in the window on the two cores. With
one protected core, the other core runs background iterations only in those passes, and the two
cores complete numbers of iterations that differ by at most their count passes, N / 60 + 2.
Together this gives

.. code-block:: text

   |b − s · N / 256| ≤ g · (N / 30 + 4) + N / 120 + 5 + N / 1,024     (Q = 2)
   |b − t · N / 512| ≤ g · (N / 30 + 4) + N / 120 + 5                 (Q = 1)

where the last term for Q = 2 is the target held at 255 for a share of 128. For Q = 1 the core
that allows host work only runs no background iteration. Above a share of 127 the pool credit then
gains about N · (s − t / 2) / 256 over N iterations, so it settles at its upper limit and the
protection is kept, and below it C moves as with one protected core of two. With g = 2 and
N = 2,048 the bounds are 2 · (68.3 + 4) + 17.1 + 5 + 2 = 168.6 iterations for Q = 2 and 166.6 for
Q = 1, which is 0.082 · N and 0.081 · N, so this derivation does not reach the tolerance of 0.05
given above. The same formulas give the bound on another profile and
another window length, with g taken from that profile. While C stays between its limits the pool
credit alone gives the tighter ``|b − s · N / 256| ≤ 2 · W`` for Q = 2, and C is cut at its upper
limit only while the core credits hold background work back. With host jobs that converge at once
every host iteration ends a job, which leaves the bound unchanged for t above 128 because a
background pass is due then anyway.

Background wait
---------------

The credit and the age limit bound the wait of a background job J for the soft pool, from the rise
of its ``soft_eligible`` bit to its dispatch, under a steady stream of host soft work. The stream
is steady when a host job is soft-eligible in every cycle of the wait and both soft cores are
enabled, not draining and allow every class.

A job whose load is cancelled by a host launch goes back to the table and waits again from its new
eligibility, and its next load is kept (section Loads). The launch of the cancelled load reaches
the generator within E of the dispatch, and the load ends within 4 · T_llr of the launch, because
the launch waits for at most one load of each of the other three contexts, as for T_r below. From
its first eligibility, J is therefore dispatched for a load that it keeps within two waits of the
bounds below, the second with a, r and I taken at its second rise, plus E + 4 · T_llr cycles and
the cycles in which the job table takes the return and makes the job soft-eligible again.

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
     - the count pass, soft count + 10 cycles
   * - T_it, T_llr, T_fill, E
     - as in the start bound below
   * - L
     - the age limit, 262,144 cycles

The wait has two bounds. The age bound A_L holds for every share from 0 to 255 and every window
from 0 to 255. The credit bound A is tighter for most tables and holds for shares of 1 to 255 and
windows of at least B · s / 128 iterations. J is dispatched within the smaller of the two that
apply.

Age bound
~~~~~~~~~

Let core k be a soft core that allows the class of J and is enabled and not draining throughout the
wait. J is dispatched within

.. code-block:: text

   A_L = L + E + (a + 1) · (T_r + T_d)
   T_r = (I + 1) · (T_d + T_it) + 4 · (T_llr + T_fill)
   T_d = (B + 1) · T_it + T_cp + T_llr + T_fill + E

cycles. From L cycles after the rise of J, the background winner of core k is J or a job ahead of
J, whose key is at least that of J, so it is aged. Core k then takes it in the first cycle in which
it has a free context and no background context, whatever the credit. T_d bounds the wait for a
free context on a core without background work, which comes at the latest when its host decode
ends, and the load and fill that follow. T_r bounds the time for which a background job holds a
context of core k. Its load and fill wait behind at most one load and one fill for each of the
other three contexts, because on the production profile a host decode lasts longer than
two loads. Once loaded, the job runs at least one pass for every host decode that ends beside it,
because at that end the core has no running context and starts its background context, and a new
host context beside it can take over only at the next preemption point. Without a host context
beside it the job runs without a break. The job therefore ends within I + 1 host decodes, each
followed by one of its passes. After the limit, core k holds in turn the background context it
held at the limit, if any, then jobs ahead of J one at a time, so at most a + 1 jobs hold a context
there before J, and each is followed by a wait for a free context. E covers the cycles between the
key reaching L and the placement.

The age bound needs no host soft work to stop and no credit, so it also covers a share of 0 and a
window of 0, under which C stays at or below zero once any credit left from an earlier table is
spent. It is far from tight, because it lets every background job advance by one pass per host
decode. With the production figures below and budgets of 30, T_d is 25,494 cycles, T_r 818,318
cycles, and A_L is 1,106,196 cycles (2.8 ms at 400 MHz) for a = 0, each job ahead adding 843,812
cycles.

Credit bound
~~~~~~~~~~~~

For s of 1 to 255 and W of at least B · s / 128, J is dispatched within

.. code-block:: text

   A   = E + T_p · (ceil((256 · W + 1) / (2 · s)) + (a + r) · I · 256 / u)
           + (a + 1) · T_d
   u   = min(2 · s, 255) for s up to 128, and 2 · s above
   T_p = T_it + (T_cp + T_llr + T_fill + E) / b

cycles, with T_d as above. This holds with both cores protectable (Q = 2). With Q = 1, u is
min(2 · s, 255) at every share, and the wait of a job of a class that only the host-only core
allows is bounded by A_L alone. A decode of at least b iterations adds one count pass and at
most one wait for a load and its fill, and a free context is given new work within E, so each
core completes an iteration at least every T_p cycles on average. C is at least −256 · W when J
becomes eligible and every host iteration then adds s, so the first term covers the host
iterations that make C positive. From then on the protected cores run background iterations for t
of every 256 of their iterations, which is u / 256 background iterations per T_p over the pool: the
target of the one protected core for a share of 128 or less, and the targets of both cores above
it. A pass that a core runs against its credit because its background job has just ended falls in
the load wait that T_p already covers. At most a + r jobs run background iterations before J is
dispatched, each up to I of them, which is the second term. The last term adds, for J and for each
job dispatched ahead of it, the wait for a free context on a core without background work, the
count pass of the job that leaves and the load that follows. A context on such a core is freed at
the latest when its host decode ends.

A also assumes that no credit is cut at the upper limit. While C is positive and the protected
cores run their background contexts, the core credits keep the pool credit level, so C grows only
while no background context can run on either core. That lasts until a host decode ends on one of
the cores, hence the condition on the window. The phases are added one after the other, so A is
not tight. The credit term also gives a lower bound: when C was at −256 · W at the rise of J and
no winner is aged, J is not dispatched before floor(256 · W / s) + 1 host iterations have
completed.

With the default scheduling table (share 64, window 16, aging shift 4, weights of 0) a counts the
background jobs that became soft-eligible before J, or in the same cycle with a lower id. On the
production profile (T_it = 760, T_cp = 583, T_llr = 707, T_fill = 404, E = 240), with background
budgets of 30 and host budgets of 1 to 30, A is 437,916 cycles (1.1 ms at 400 MHz) for a = 0
and r = 2, and 114,636 cycles when no background job holds a context. Each job ahead adds 187,134
cycles. The window of 16 covers host budgets of up to 30 at the default share. For a share of 127
or less u / 256 equals 2 · s / 256, so A is the same as under the earlier rule of one protected
core. For a share above 128 the second term is half of what one protected core gave.

Placement
---------

A host winner is placed on a core that has a free context. The cores are ranked as follows, and the
lowest rank wins, ties going to the lower core number:

.. list-table::
   :header-rows: 1

   * - Rank
     - Core
   * - 0
     - idle
   * - 1
     - a background context that yields at its next preemption point: not protected, or protected
       with D'_k at or below 0
   * - 2
     - host work only
   * - 3
     - a protected background context with D'_k above 0

The ranks use the protection and D'_k of the same cycle, grants of that cycle included, so they
agree with the choice the core will make. A host job of rank 1 starts at the next preemption point
of the background job, because D'_k only grows by host iterations and none runs before. Beside
host work it waits for that job to finish, and at rank 3 it waits for the core credit to be spent,
as stated under Host progress on a protected core.

A background winner is placed on a core that has no background context and a free context, lowest
number first, within the rules of the section Share credit. While C is zero or negative, a core
whose mask allows host work takes one only when no host job is soft-eligible or its winner is
aged, and the lowest-numbered core whose winner is aged is chosen first. The job goes to the
lower-numbered free context of the core. A core takes no job when its ``core_enabled`` is low or
it is draining.

While a core holds a background context and a host context that is placed, loading, loaded or
suspended, the scheduler requests a switch in every cycle, naming the context that the choice of
the section Choice at a preemption point picks. When that is the running context the request
withdraws any switch the core still holds. The core takes a request for a host context from its
placement on, while the context is still free, so a core with no running context waits for the host
load instead of starting the background job, and a running background job stops at its next
preemption point. The core waits only while the requests go on, so a placed host job cancelled by a
drain or an abort releases it. A draining core gets no request for its background context.

Two host contexts of one core run in the order of their placement. The generator serves host loads
oldest first, so the host loads of a core begin in that order and the core takes the order from
them. A free core therefore waits for the load and schedule-cache fill of the host context placed
first, even when the one placed later hits in its cache and could start sooner.

Loads
-----

The LLR generator runs one load at a time and serves host loads first. A host launch that finds a
background load that the core has not yet opened, because no column is taken while the context's
cache still has a fill outstanding, puts that load back in the generator's queue instead of
cancelling it, so its job is not returned and its mark does not change. A host launch that finds it
streaming a background load cancels that load unless the load is kept: the core's background
context is invalidated and the job goes back to the table as eligible, to restart later from its
channel LLRs. A background load is kept when a background load of the same job ended cancelled
before and the job has finished no load since (Kyllini-LDPC LLR generator, section Cancels and
returns). A job is thus cancelled for a host launch at most once before it finishes a load, and a
background job placed again after such a cancel keeps its load and runs. A host launch that finds a
kept background load or a host load streaming waits for it. A cancel request of the scheduler, for
a drain or an abort, cancels a kept load as well. Schedule-cache fills of host soft contexts take
the fill bus ahead of every other fill when the current fill ends. Each soft context requests its
fill on a line of its own (Kyllini-LDPC configuration path, section Fill bus), so a host context's
request waits neither for a background request of its core nor for the hard fills ahead of that
request, also when the host launch has cancelled or put back the background load. The profile
store keeps four soft-list entries per word, so the production profile's soft list of 573
circulants fills in 2 + 144 cycles.

Drains
------

Draining a soft core stops its elections and ends its protection. A running host job finishes on
the core. A host context that is loading, loaded or suspended but not running also stays, takes over at the next preemption point and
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
load from its launch to the core taking its last column, T_ahead the part of T_llr before the core
takes its first column, T_fill the host schedule-cache fill from its request
(2 + ceil(soft_count / 4) words, plus the rest of a fill already on the bus, at most 2 + 256 words)
and E the election and placement latency. The first preemption point of the background job comes at most T_it after the
host job is placed, and a core with no running context starts no background context while the host
job waits for its load. The core then waits for the load and for the fill of the host context,
which is requested with the first column of the load. An escalated host job therefore starts within

   B = E + max(T_it, T_llr, T_ahead + T_fill)

cycles of becoming eligible, because it is placed on an idle core or at rank 1 of the section
Placement, beside a background context that yields at its next preemption point.

The bound needs such a place when the job leaves the election trees. It does not hold while the
host jobs ahead of the job in the election order (earlier deadline first), the job included,
outnumber the enabled soft cores that are not draining, hold no host work and are not at rank 3,
because the job then waits for a whole host decode or for a core credit, and no placement rule
shortens that wait.

A protected core is at rank 1 whenever its host demand has stayed within its part. D_k is at most
256 after any host iteration, and every background iteration takes 256 − t from it, so D'_k is at
or below 0 once the core has completed

   m = ceil(256 / (256 − t))

background iterations since its last host iteration, the running one included. The start bound
therefore holds on a protected core that has run at least m background iterations since its last
host iteration. In the acceptance scene (both soft cores on background jobs of 30 iterations, the
background queue full and no host soft work before the escalation) both cores meet this at every
share, because D_k then sits at its lower limit. A host job that escalates within m iterations of a
host iteration on both cores can wait up to the bound of the next section. A core whose mask
allows no background class holds no background job in that scene, unless one was placed there
before a mask swap, so an escalated host job is placed on it at rank 0 while it is idle.

The target, and so m, follows P. With Q = 1 a share above 128 gives t = 255 and m = 256.

.. list-table::
   :header-rows: 1

   * - Share s
     - t for Q = 2
     - m for Q = 2
     - t for Q = 1
     - m for Q = 1
   * - 32
     - 64
     - 2
     - 64
     - 2
   * - 64
     - 128
     - 2
     - 128
     - 2
   * - 120
     - 240
     - 16
     - 240
     - 16
   * - 128
     - 255
     - 256
     - 255
     - 256
   * - 129
     - 129
     - 3
     - 255
     - 256
   * - 160
     - 160
     - 3
     - 255
     - 256
   * - 192
     - 192
     - 4
     - 255
     - 256
   * - 240
     - 240
     - 16
     - 255
     - 256
   * - 255
     - 255
     - 256
     - 255
     - 256

While no soft core that may take host work is enabled and not draining, no host job is placed, and
the bound of a job that is eligible in that time counts from the cycle in which such a core is
enabled again.

A one-sense load is bound by its nb columns at one per cycle and a soft-attempt load at Z = 256 by
its 3 · ceil(N / 512) sense-buffer words at one per cycle. On the production profile a load takes
159 cycles for one sensing and 236 for the soft attempt. Ahead of the host load the generator may
first have to cancel a background load, up to 6 cycles, or finish a kept one, up to 235 cycles,
which is the rest of a soft-attempt load that started in the cycle of the host launch
(Kyllini-LDPC LLR generator, section Load times). It then serves the host loads launched before,
oldest first. A job placed at rank 0 or 1 has no other host job waiting on its own core, so these
belong to the other core, and one of them at most is ahead unless the other core holds two host
jobs that have not loaded, the later one placed at rank 2. With one, T_ahead is at most
235 + 236 = 471 cycles, and T_llr at most 471 + 159 = 630 cycles for one sensing and
235 + 236 + 236 = 707 for the soft attempt. T_llr counts one read per cycle on the generator's
sense-buffer port, and every cycle that a soft-attempt read waits for its bank adds one.

E counts from the cycle in which the job becomes soft-eligible to the cycle in which its launch
reaches the generator. The election trees take 4 cycles, the placement is made in the cycle in
which the winner leaves them, and the dispatch reaches the job table one cycle later. Each host
dispatch ahead of the job adds at most 5 cycles, because the dispatched job leaves the trees'
inputs in the cycle after its pick and the next winner leaves the trees 4 cycles later, and each
background dispatch ahead of it adds 1. With positive credit or an aged background winner at most one
background dispatch per core goes ahead, because a core holds at most one background context. The
rest of E is the job table's dispatch queue and launch.

A kept background load ahead of the host load delays the host load only. The core waits for the
host load at the first preemption point of its background job, or at once when nothing runs, also
when the kept load is that of its own background context, so the kept load adds to T_llr and
T_ahead and not to T_it.

For the production profile T_it stays under 760 cycles and T_fill under 404, and with at most one
host load of the other core ahead T_llr is at most 707 and T_ahead at most 471. T_it and T_llr give
B = E + 760, within 1,000 cycles for E up to 240, with 53 cycles of bank waits left before T_llr
reaches T_it. The fill term exceeds T_it when the host context's cache must be filled and T_ahead
exceeds 356 cycles, which needs a kept background load and a host load of the other core both ahead
of the host load. T_ahead + T_fill then reaches 471 + 404 = 875 cycles, and B = E + 875 is within
1,000 cycles only for E up to 125. Without a kept load ahead T_ahead is at most 6 + 236 = 242
cycles, so T_ahead + T_fill is at most 646, and a context whose cache holds the profile needs no
fill. With two host loads of the other core ahead, T_ahead reaches 6 + 2 · 236 = 478 cycles, or
235 + 2 · 236 = 707 behind a kept load, where T_llr reaches 943. T_ahead + T_fill is then 882 or
1,111 cycles, so B is within 1,000 cycles only for E up to 118 when the cache must be filled and
not at all behind a kept load, and behind a kept load with no fill only for E up to 57. A profile
whose iteration length exceeds 1,000 − E cycles cannot meet the bound by preemption at iteration
boundaries, so the bound is stated for the production profile.

Host progress on a protected core
---------------------------------

A host context on a protected core never waits for the pool credit alone. Once it is runnable, the
core runs background passes only while D'_k is positive, and at most m background iterations and
one count pass can follow one another before D'_k is at or below 0 or the background job ends.
Every pass is at most T_it long, and m is that of the target in force. A host decode of R passes
(its iterations and any count pass) placed beside a protected background context therefore ends on
the core within

.. code-block:: text

   H = E + T_llr + T_fill + (R + 1) · (m + 2) · T_it

cycles of becoming soft-eligible, whatever the other core does. The end is the result offer, or the
last output word of a successful decode. On the production profile with a host decode of one pass,
H is 393,511 cycles at a share of 128 (m = 256) and 28,711 cycles at a share of 120 (m = 16),
with T_it = 760, T_llr = 707, T_fill = 404 and E = 240. An abort of the host job takes effect at
the next preemption point of the host context, or at once when it is loaded or suspended, because
its context is then yielded, and its job, bank references and slot are freed as for any abort.
