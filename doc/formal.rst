Kyllini-LDPC formal proofs
==========================

Six properties of the block are proved with SymbiYosys on small harnesses in ``dv/formal``: one
completion per job, the bank reference counts (in two proofs, one per side of the reference ports),
the preemption rules of the soft pool (in two proofs, the switch requests of the scheduler and the
spending of a protected core's credit), the cycle bound of a soft core's pass, the handling of
read-level tracking (in five proofs, of the outcome of each sample with the shift moves, of the
accumulated values, of the decisions, of the level-update port and of the shifts bound at
submission), and the order of the fill bus (in two proofs, the answers of the profile store to its
ten request lines and the request lines of a soft core's schedule cache). Every proof is complete.
It runs k-induction with the ``smtbmc`` engine and Yices, except for the prove tasks of the two job
table proofs and of ``soft_fill_lines``, which use Bitwuzla, and passes only when both the base case
and the induction step pass.
Each proof also has a cover task, which must reach the events that its assertions check, so that
assumptions which exclude every run cannot pass unnoticed. ``make formal`` runs the prove and cover
task of every proof, two at a time, and fails unless all of them end in a pass.

The prover takes immediate assertions and clocked assertions of a single expression, but no
implications or sequences, so the harnesses state each property as immediate assertions. The same
properties are written again as concurrent assertions at the end of ``kyl_job_table``,
``kyl_cfg_mgr``, ``kyl_sched_soft``, ``kyl_sched_credit``, ``kyl_soft_issue``, ``kyl_track`` and
``kyl_top``, where every simulation checks them. For the fill bus, the concurrent assertions of
``kyl_profile_store`` and ``kyl_soft_cache`` check one answer at a time, the held requests, the open
fill of each core, the host-first grant and the lines raised exactly while their contexts wait. The
count of fills granted while a host soft request waits, the rate of a fill and the store that never
idles while a request waits are proved only.

.. list-table::
   :header-rows: 1

   * - Proof
     - Units
     - Properties
     - Induction depth
   * - ``job_completion``
     - ``kyl_job_table``, ``kyl_cpl``
     - every admitted job leaves one completion record, no record leaves for a job that is not
       live, the completion port sends each queued record once, and a submission is refused
       exactly while its id is live
     - 2
   * - ``bank_references_table``
     - ``kyl_job_table``
     - an admission that passes its checks raises its references once, with the banks current in
       its submission cycle, and its record releases exactly those references; a rejected job
       raises and releases none
     - 2
   * - ``bank_references_config``
     - ``kyl_cfg_mgr``
     - each bank's count equals the number of live jobs bound to it, a table word is accepted only
       into a bank that is not current and that no job holds or is about to hold, and the schedule
       caches are dropped only for a bank that no job holds
     - 3
   * - ``soft_switch``
     - ``kyl_sched_soft`` with its election, credit and control units
     - beside a background context, a host context that is placed, loading, loaded (finished
       loading and not yet run) or suspended is named by the switch request of the next cycle
       unless the choice at a preemption point picks the background context, a chosen background
       context is named beside a waiting or running host context, a switch names a background
       context only when the choice picks it, protection is held only with positive credit, a
       runnable background context, no drain and a core that is enabled and allows a background
       class, and no more cores are protected than the protectable ones, and at most one for a
       share of 128 or less
     - 4
   * - ``host_progress``
     - ``kyl_sched_credit``
     - once m = ceil(256 / (256 − t)) background iterations of a core have reached its credit since
       its last host iteration, the core credit is at or below zero, so the choice at the next
       preemption point picks a waiting host context; with ``soft_switch`` a host context beside a
       protected background context is requested after at most m background iterations
     - 3
   * - ``soft_pass``
     - ``kyl_soft_issue``
     - a pass of C circulants in n layers of largest degree D issues its last circulant within
       C + (n − 1) · (D + 8) cycles of its start and pulses ``iteration_done`` within
       C + n · (D + 8) + 3 cycles (Kyllini-LDPC soft core, section Cycle counts), and once the
       write-backs of the layers before the current one have landed the issue stage issues in
       every cycle
     - 2
   * - ``track_samples``
     - ``kyl_track``
     - every sample that enters is ignored, added to its group or found stale as the rules decide
       (Kyllini-LDPC interface, section Read-level tracking) and exactly once, as each group's
       samples sent less those resolved equal the engine's stages that hold the group,
       ``evt_sample`` and ``evt_stale`` count each sample once, a firmware write sets its shift,
       and the engine moves a shift only in the cycle in which a sample of the group is added,
       from the shift that sample was checked at, by at most one step and towards a limit that
       the shift had not reached
     - 10
   * - ``track_values``
     - ``kyl_track``
     - each add starts from the values that its group holds after every earlier add and
       saturates as the rules say, the group restarts only when its count reaches the window, a
       fresh group holds zero and the memory holds the values of every other group
     - 10
   * - ``track_decisions``
     - ``kyl_track``
     - as ``track_values``, and with the tracking registers free in every cycle, each decision is
       one that the rules give for some value of each register field held from three cycles
       before the sample's entry to its decision: a move up or down by the fraction, floor and
       polarity, by one step and clamped at the limits, or no move
     - 10
   * - ``track_levels``
     - ``kyl_track`` with ``kyl_track_update``
     - the level-update port follows the dirty marks of the rules: an offer waits unchanged until
       it is taken, a free port makes a new offer exactly when a group is dirty, of the first dirty
       group after the last one offered and with the shift that the group held in the cycle
       before, no group is offered again without a change since its last offer, and every dirty
       group is offered within 4 new offers
     - 10
   * - ``track_binding``
     - ``kyl_track``
     - a submission of any cycle is given by ``group_shift`` the shift that its group holds in
       that cycle, which changes only at the end of a cycle with a firmware write, to the written
       value, or with the add of a sample of the group
     - 10
   * - ``fill_order``
     - ``kyl_profile_store``
     - at most one line is answered in a cycle, and only a line whose request the store holds in
       its flops unanswered, a hard line only while it is raised and a dropped soft line only in
       its first two cycles low; a fill is answered only while none is open or in the cycle of the
       open fill's last word, and each of its words comes from the second cycle after the answer,
       names the core of the answered line and carries the next index of the header words and the
       named list; of any three cycles from then to its last word, at most one has no word, and
       the store never idles while a request waits; a fill granted while a line with
       ``soft_list`` and ``host`` set is in the flops goes to such a line; from the cycle in which
       a host soft request reaches the flops to its answer or its drop, only lines with
       ``soft_list`` and ``host`` set are granted, each other line at most once
     - 2
   * - ``soft_fill_lines``
     - ``kyl_soft_cache``
     - each context's line is raised exactly while its cache waits for a fill, from the cycle after
       the claim of a miss to its answer or to the cycle in which the context is freed, whatever
       the other line does, falls only then, and names the claimed profile and bank with
       ``soft_list`` set and ``host`` of the claim; ``idle`` and ``complete`` of each context
       follow the answer on its own line, the drop of its request, after which the context is
       empty and not idle for two cycles, and the last word of its own fill; the header flops,
       the first two list words and the list writes of a fill go to the context answered last,
       also when the next answer comes with that fill's last word, and those of the fill of a
       dropped request go to no context
     - 2

Sizes
-----

The job table proofs run with 4 jobs. The job count is a constant of ``kyl_pkg``, so
``make formal`` builds a copy of the package with ``NUM_JOBS`` set to 4 (``KYL_FORMAL_JOB_COUNT``
changes it). The count sets the width of every job-indexed vector and the number of ids that the
induction has to relate. With 4 jobs the completion, read-request and soft launch queues of the
table (4 entries each) can be full, as can the abort and read queues, whose depth is the job count.
The job table proofs at 128 jobs were not run. The completion queue of ``kyl_cpl`` has 2 entries
in the proof, through its configuration parameter, and its ring has 4 entries at address 0.

The reference counts are 8 bits wide. The proof shows that each count equals the number of live
jobs bound to its bank, so a count never falls below zero, and it cannot exceed the job count. At
the full size of 128 jobs the same equality would keep every count below its limit of 255, but it
is proved at 4 jobs only. The configuration proof with 128 jobs did not finish its induction step in 13 minutes
and was stopped, so it also runs with 4 jobs.

The scheduler proofs run at full size, with 128 jobs.

The fill bus proofs run at full size, with ten request lines, both contexts of a soft core and fills
of every length that the header flops give, up to 2 + 512 words. The profile RAM of
``kyl_profile_store`` and the list RAM of ``kyl_soft_cache`` are replaced by models whose read data
is free at every read, so every header and list content is included.

The tracking proofs run with 4 groups, set by the ``GROUPS`` parameter of ``kyl_track``, and the
package is not copied. Samples, firmware writes and window reads name groups 0 to 3 only. Shifts,
accumulators, counts and the tracking registers have their full widths, so saturation and the
shift limits of ±127 are included, except in ``track_decisions``. That proof runs with
accumulators of 6 bits, set in a copy of the package (``KYL_FORMAL_TRACK_BITS`` changes it),
because with 16 bits its prove task had not finished after 6 minutes with Yices, Bitwuzla or
Boolector and was stopped. The rule uses the accumulator width only in its sums, products and
comparisons, which keep their form at 6 bits, and saturation then happens at 63. The induction
step alone passes at depth 2 for ``track_samples`` and at depth 4 for ``track_values``. Both run to depth 10 all the same, because a
sample takes five cycles from its entry to its event. A fault between two samples of one group
that enter three cycles apart then ends in a counterexample from reset instead of a failed
induction step.

The pass proof runs with soft lists of at most 16 circulants and layers closed at 4 circulants. The
package copies of the proof set ``MAX_CIRC`` and ``MAX_LAYER_EDGES`` to these values
(``KYL_FORMAL_CIRCULANT_COUNT`` and ``KYL_FORMAL_LAYER_EDGES`` change them). The harness keeps the
columns of every circulant between its issue and its write-back, up to four layers of them, and
relates each scoreboard bit to these columns, so both limits set the size of the induction. The
stall rules depend on a layer's degree only through the cycle at which its last write-back lands,
which the proof follows for every degree up to the limit, the close at the limit included. Lists of
up to 1,024 circulants and layers of up to 192 are checked only in simulation. Column numbers
are cut to 4 bits (``KYL_FORMAL_COLUMN_BITS``), so 16 columns, as many as a list of the proof holds
circulants. The scoreboard uses a column number only to tell it apart from others, so every pattern
of repeated and distinct columns in such a list is included. With all 256 columns the induction
step had not finished after 3 minutes and was stopped, against 27 s with 16.

Assumptions
-----------

The harnesses drive every input of the units freely, except for these rules of the units around
them.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
     - Source
   * - job table proofs
     - the scheduler dispatches only a job that was eligible in the cycle before and that it did
       not dispatch in that cycle, and never one job to both pools in a cycle
     - Job table and hard-pool scheduler, section Scheduler
   * - job table proofs
     - recovery answers each read request once, for the job that it names
     - Job table and hard-pool scheduler, section Ladder
   * - job table proofs
     - a hard core ends each launch it took with one failed result or one ``out_done``, and the
       soft cores and the LLR generator end each soft launch with one failed result, return or
       ``out_done``
     - Job table and hard-pool scheduler, section Job states
   * - job table proofs
     - in a cycle at most one of the result, return, ``llr_return`` and ``out_done`` channels
       offers a given job, because only the unit that holds the job can end its launch
     - Job table and hard-pool scheduler, section Job states
   * - ``job_completion``
     - the ring answers only writes that it has taken
     - Kyllini-LDPC output path
   * - ``bank_references_config``
     - a table word and a commit never meet, and a table word comes no sooner than three cycles
       after a commit
     - Kyllini-LDPC configuration path, sections Reference counts and When requests meet
   * - ``bank_references_config``
     - jobs bind to the current banks of a valid profile in the cycle of their submission and raise
       the count one cycle later, and release what they raised
     - proved by ``bank_references_table``
   * - ``soft_switch``
     - each context reports a defined state, and at most one context of a core runs
     - Kyllini-LDPC soft core, section Contexts
   * - ``host_progress``
     - the share and the protectable cores stay the same throughout, and no iteration ends in the
       first cycle after reset
     - one scheduling table; a pass needs a load before it
   * - ``soft_pass``
     - a layer closes in S5, five cycles after its last circulant issues, W0 then reads its
       circulants one a cycle in layer order, and each clears its column in W4, four cycles after
       its read
     - Kyllini-LDPC soft core, section Pipeline
   * - ``soft_pass``
     - a pass starts only while none runs or in the cycle in which the core sees the running one
       drained, two cycles after its last write-back, and ``iteration_done`` pulses one cycle later
     - Kyllini-LDPC soft core, section Contexts
   * - ``soft_pass``
     - the soft count is 1 to ``MAX_CIRC``
     - Kyllini-LDPC soft core, section Hazards
   * - tracking proofs
     - the window is 1 or more, the fraction 16 or less and the step 1 or more, and the lower
       limit is not above the upper one
     - Kyllini-LDPC interface, section Registers
   * - tracking proofs
     - samples, firmware writes, window reads and submissions name one of the 4 groups
     - the size of the proof
   * - ``fill_order``
     - each hard line holds its request, unchanged, until the cycle of its answer, and each soft
       line until its answer or its drop, after which it stays low for another cycle; table words
       come at most once in three cycles
     - Kyllini-LDPC configuration path, section Fill bus
   * - ``soft_fill_lines``
     - the store answers one line at a time, a raised line or one in its first two cycles low
       after a drop, answers a fill of the core only while none is open or in the cycle of the
       open fill's last word, and sends the words of a fill from the second cycle after its answer
     - Kyllini-LDPC configuration path, section Fill bus; proved by ``fill_order``
   * - ``soft_fill_lines``
     - the core claims only a context whose cache is idle
     - Kyllini-LDPC soft core, section Contexts

The payload and totals RAMs of the job table are replaced in these proofs by a model whose read
data is chosen freely at every read, except for the profile, binding and rejected fields of the
payload, which are stored. Steps, slots, time totals and decoder results are therefore arbitrary,
which covers every ladder path at once. The reference proof is split at the ``ref_inc`` and ``ref_dec`` ports. The table proof
shows that the ports behave as the configuration proof assumes.

The induction needs helper invariants, which are asserted and proved with the properties: a live
job is in exactly one queue, pipeline stage or unit, or is eligible, and the place fits its state;
every outcome of stage 2 moves the job to exactly one place; each queue's level agrees with its
pointers; the registered room of the completion queue is set only while the queue has a free
entry; and the followed fields of every live job match what its admission counted. The places
include the completion record in stage 3, which fits the done state, and the abort register in
front of the abort queue, which fits the aborting state. A job that was eligible in the cycle
before and not dispatched then is still eligible or waits in that register, and the eligibility
flops agree with the state. Without these two places the induction
step of both job table proofs fails from a state that the design reaches, and a bounded run from
reset fails the helper itself.
The places also include the input register of every event channel, with its capture stage and its
two entries, which fit the state that the channel's event expects. Each input register's count is
at most 2, its write pointer follows its read pointer and count, and its ready and capture stage
are set only while a beat can still find room. The result and return registers of one soft core
never hold the same job. ``bank_references_table`` also asserts that a submission in stage 1
carries the job, profile, banks and profile validity that the harness recorded for the submission
of the cycle before. With it the induction step passes at depth 1, and the proof still runs its
base case to depth 2.

The tracking registers, firmware writes, window reads and ``lvl_ready`` are otherwise free in every
cycle, so the tracking proofs include registers that change in every cycle and firmware writes in
consecutive cycles, which the register file never makes. A register write is ordered only against
samples that enter four or more cycles after it, and each write is ordered on its own. The
harness therefore keeps every register field over the eight cycles from three before a sample's
entry to its decision, and accepts a decision when some choice of one value per field from these
cycles gives it. Because the rule is monotonic in the fraction and the floor, and each limit and
step enters only through a comparison or the clamp, the check uses the least and largest value of
each field, the polarities seen, and whether the new shift equals the old one plus a step of the
flight or a limit of the flight. With registers that hold still this is exactly the rule. The
restart of ``track_values`` is checked the same way against the least and largest window.

The tracking harness follows each sample through the cycles e + 1 to e + 5 of the rules and takes
the changes of a shift from ``group_shift`` and the firmware writes, so whether a sample is stale
is decided without the engine. ``track_samples`` replaces the accumulator memory by a model whose
read data is free at every read, so any add can end in a decision in either direction.
``track_values`` and ``track_decisions`` keep the memory of ``kyl_track``, which is held in flops at 4 groups, from a free
initial content, and follows each group's values in the harness, cleared by every firmware write
and by every restart. Their helper invariants are that a fresh group holds zero and that the memory
holds the values of every other group. Both tracking proofs also need the invariants that each
stage of the engine holds the sample that the rules place there, with the same staleness, and that
a sample that is not stale is at its group's shift.

``track_levels`` and ``track_binding`` use the memory model of ``track_samples``, so every add may
move a shift. ``track_levels`` keeps the dirty marks of the rules from the changes of
``group_shift`` and the firmware writes, and relates them to the marks of ``kyl_track_update`` and
to the flops that hold its pointer decoded. Its helper invariants are that an offer on the port
names the last group offered, that a group offered without a change since has no mark, and that
each offer made while a group waits brings the round robin closer to it. ``track_binding`` drives a free submission in
every cycle and keeps the shift of each group by the rules, set by a firmware write at the end of
its cycle and by the engine only at the end of the add of one of the group's samples.

The requests of ``fill_order`` are otherwise free, so the hard lines may also carry ``soft_list``
and ``host``. In the design only lines 6 to 9 carry ``soft_list``, so a host soft request waits for
the rest of the fill on the bus and at most three other fills. ``soft_fill_lines`` leaves ``dest``,
``index``, ``last`` and the data of every word free, so fills of a single word, words beyond the
list and words for other cores are included. Its claims, commits, list reads and ``ctx_free`` are
free, so a context can be freed in any cycle of its wait, the first included.

The fill order harness follows the fill answered last from its answer to its last word and relates
it to the fill engine, the read stage and the broadcast registers of the store: the core, the list
base, the next index, the last flags, and that a cycle of the engine without a read had a table
word for the profile RAM in the cycle before. For the count it asserts that the rotation pointer
has passed every line served while a host soft request waits and has not passed the waiting line.
The cache harness keeps each context's state and tag as the soft-core document describes them, and
relates them to the state, tag and open-fill registers of the cache.

The pass proof takes the issue stage as it is, with its scoreboard and layer-close rule, and
replaces the check and update stages by a model of their depths that returns the column of every
issued circulant to the scoreboard in W4. The schedule cache and its memory are left out, so every
list entry (column, shift and last-in-layer flag) and the pass kind are free at every start and
every word read. A list that repeats a column within a layer is therefore included. Its helper
invariants relate each scoreboard bit to a column still in flight, the marks to the columns of the
open layer, the layer-close counter to the layers in S1 to S5, and the cycle at which the last
write-back of the closed layers lands to the cycles counted since the start.

Not covered
-----------

The proofs are safety properties. That a live job is always in exactly one place shows that no job
is lost, but that each job reaches its completion is left to simulation. The proofs do not cover
the content of the ring writes, the slot releases or the time totals, nor a job count other than
4 on the job table.

The pass proof takes the depths of the check and update stages, the drain seen by the contexts and
the rule that a pass starts only after the last one drained from the specification, and does not
prove them against ``kyl_soft_check``, ``kyl_soft_update`` and ``kyl_soft_ctx``. The concurrent
forms check the bound against the real stages in every simulation, the issue part in
``kyl_soft_issue`` and the bound to ``iteration_done`` in ``kyl_soft_core``. The count pass has no
stall and raises no ``iteration_done``, so only the issue part covers it. The bound of the production profile, 1,314 cycles to ``iteration_done``, holds for
the design but exceeds the 760 cycles that the start bound of the soft pool takes for the iteration
length, so that start bound still rests on the measured iteration of the production list.

The decision rule is proved only with 6-bit accumulators. The tracking proofs do not cover the
window read, nor 256 groups. The count of samples per group reads the engine's stages. The
concurrent assertions in ``kyl_track`` count the samples in flight over all groups only. They
check each decision and restart against the register fields of the sample's flight, as
``track_decisions`` does, with the full accumulator width, and the level-update port as
``track_levels`` does, over all 256 groups. Their check of the offer of a free port starts in the
second cycle after reset, because a reset that ends at a clock edge is seen by the port and by the
disable of the assertion in different cycles.

The fill bus proofs cover the order of the answers and where the words go, not their content nor
the length of a fill against its header. That a host soft request is answered within a number of
cycles follows from the counts, the longest fill of 2 + 256 soft or 2 + 512 hard words and the rate
of two words in three cycles, and is not proved as a cycle bound. The wiring of the ten lines in
``kyl_top`` and the soft core's claims, which follow ``idle``, are checked in simulation only.

``track_binding`` proves the shift that the job table is given in the submission cycle, not the
job table itself. That the job table takes it in that cycle, keeps it to the job's completion and
that every sense request of the job carries it is checked in simulation only, by the concurrent
assertions in ``kyl_job_table`` (on the read requests) and ``kyl_top`` (on the sense request
port).

The scheduler proof reads the scheduler's own records (context taken, host or background) and its
core credits. The core credit after the running pass is computed in the harness from the share of
the scheduling table and the protectable cores formed from the masks, enables and drains, with the
targets and limits of the soft-pool specification, and not taken from the scheduler. The host
progress proof holds one share and one set of protectable cores throughout, and its concurrent
form in ``kyl_sched_credit`` starts its count again after a change of the target. That a core takes the switch it
is asked for at its next preemption point is a rule of the soft core, which simulation checks and
no proof covers.

Run time
--------

``make formal`` ran its twelve tasks, two at a time, in 3 min 3 s of wall time on a machine shared
with other work. Every task passed, and every prove task ended in a proof by k-induction.

.. list-table::
   :header-rows: 1

   * - Proof
     - Prove task
     - Cover task
   * - ``job_completion``
     - 67 s
     - 5 s
   * - ``bank_references_table``
     - 134 s
     - 6 s
   * - ``bank_references_config``
     - 11 s
     - 2 s
   * - ``soft_switch``
     - 34 s
     - 47 s
   * - ``host_progress``
     - 10 s
     - 0 s
   * - ``soft_pass``
     - 28 s
     - 3 s

That run predates the totals stage of the job table. The two job table proofs were then run again
on their own, two tasks at a time, on the same machine under a load of about 20 to 30 runnable
processes on eight cores. Both passed by k-induction, and both cover tasks passed. The prove task
of ``job_completion`` took 760 s and that of ``bank_references_table`` 994 s, with cover tasks of
33 s and 28 s. The ``job_completion`` prove task of the code before the totals stage took 598 s in
the same period, so the load accounts for most of the increase over the table above.

The prove task of ``bank_references_table`` is run with Bitwuzla and the stage 1 invariant because
with Yices alone it had taken 1,636 s of its 1,800 s limit on a loaded machine. Pinned to two cores
(``taskset -c``) on the eight-core machine under a load of 15 to 20 runnable processes, the earlier
form took 166 s and 320 s with Yices in two runs and 114 s with Bitwuzla, and with the stage 1
invariant it took 373 s with Yices and 30 s to 56 s with Bitwuzla over five runs. Its cover task
stays on Yices, which reaches the release in 11 s to 13 s against 56 s with Bitwuzla.

With the input registers of the event channels, the prove task of ``job_completion`` took 1,919 s
with Yices, and 1,783 s in a later run pinned to two cores, so it now runs with Bitwuzla as well. With Bitwuzla the induction step of both job
table proofs passes at depth 1, so the helper invariants above are enough and the time went to the
solver. The two proofs were run with ``make formal``, two tasks at a time and pinned to two cores
of the eight-core machine under a load of about 4 runnable processes, in 51 s of wall time. The
prove tasks took 33 s (``job_completion``) and 34 s (``bank_references_table``), and the cover
tasks, on Yices, 17 s and 7 s. Each prove task run once more on its own, pinned in the same way,
took 29 s and 40 s.

The tracking proofs and ``bank_references_table`` were run together with ``make formal``, two tasks
at a time and pinned to two cores, under the same load, in 4 min 10 s of wall time. Every task
passed, and every prove task ended in a proof by k-induction.

.. list-table::
   :header-rows: 1

   * - Proof
     - Prove task
     - Cover task
   * - ``bank_references_table``
     - 56 s
     - 13 s
   * - ``track_samples``
     - 26 s
     - 2 s
   * - ``track_values``
     - 147 s
     - 7 s
   * - ``track_decisions``
     - 181 s
     - 8 s
   * - ``track_levels``
     - 26 s
     - 5 s
   * - ``track_binding``
     - 22 s
     - 4 s

The six tasks of the first three tracking proofs, with the registers held still in
``track_decisions``, were first run on their own, two at a time, in 3 min 11 s of wall time on an
eight-core machine under a load of about 32 runnable processes. The prove tasks took 44 s
(``track_samples``), 163 s (``track_values``) and 140 s (``track_decisions``), and the cover tasks
5 s, 7 s and 7 s. All three prove tasks ended in a proof by k-induction. After ``kyl_track`` began
to refuse a step of 0, the three proofs passed again, with the ``top_track`` suite running beside
them, in 85 s, 331 s and 284 s.

The tracking cover tasks reach a sample made stale by each rule, a move, a burst of one group in
which the second sample is stale by the move of the first, an ignored sample, adds one, two and
three cycles after an add of the same group, a saturated accumulator, a restart, a move up with
the polarity set at a fraction of 15, a restart without a move above the largest floor, a move
down that is clamped at the lower limit, and moves while a write of the polarity, of the fraction
and of the upper limit is in flight, the last clamped at the lower of two limits. On the
level-update port they reach a change while an offer waits, an offer made in the cycle of a
firmware write of its group, and each group passed over by 3 offers before its own. The binding
task reaches submissions in the cycle of a firmware write that changes the shift, in the cycle
after a firmware write, and in the cycle after a move by the engine.

The fill bus proofs were added with the ten request lines of the profile store and the dropped
requests of the soft lines, and the full ``make formal`` of all 13 proofs then ran its 26 tasks,
two at a time on the eight-core machine under a load of 2 to 7 runnable processes, in 2 min 37 s
of wall time. Every task passed, and every
prove task ended in a proof by k-induction.

.. list-table::
   :header-rows: 1

   * - Proof
     - Prove task
     - Cover task
   * - ``job_completion``
     - 24 s
     - 9 s
   * - ``bank_references_table``
     - 33 s
     - 7 s
   * - ``bank_references_config``
     - 11 s
     - 1 s
   * - ``soft_switch``
     - 29 s
     - 42 s
   * - ``host_progress``
     - 9 s
     - 0 s
   * - ``soft_pass``
     - 20 s
     - 2 s
   * - ``track_samples``
     - 8 s
     - 1 s
   * - ``track_values``
     - 25 s
     - 2 s
   * - ``track_decisions``
     - 40 s
     - 4 s
   * - ``track_levels``
     - 8 s
     - 2 s
   * - ``track_binding``
     - 7 s
     - 1 s
   * - ``fill_order``
     - 4 s
     - 5 s
   * - ``soft_fill_lines``
     - 1 s
     - 1 s

The prove task of ``soft_fill_lines`` runs with Bitwuzla because with Yices its induction step had
not finished after 15 minutes and was stopped. Its cover task stays on Yices. The induction step of
``fill_order`` fails at depth 1 and passes at depth 2. That of ``soft_fill_lines`` passes at depth
1, and the proof runs to depth 2 all the same.

The cover task of ``fill_order`` reaches a host soft request answered while a request without
``host`` has waited longer, a host soft request answered after the fill of another host soft line
granted while it waited, an answer to one line of soft core 6 while both its lines wait with
``host`` set, an answer in the cycle of the last word of the fill before, a fill word delayed by a
table word, a word two cycles after such a delay, an answer to a request that found the store idle,
an answer with the last word to a request that waited through that word, and answers to a
dropped soft line in its first and in its second cycle low.

The cover task of ``soft_fill_lines`` reaches, on each line, a background context's line raised
first, passed by the answer of the host context's line and answered after it, an answer in the
cycle of the open fill's last word, a claim that hits, a commit that drops the tag of a context
whose fill streams, the last word of a fill that has written both header words and the first two
list words, a dropped request, and the last word of a dropped request's fill while the same context
waits on its line for the fill of its next load.

The cover task of ``soft_pass`` reaches an ``iteration_done`` exactly at the bound, 23 cycles after
the start of a pass of two layers of one circulant each, the second reading the column of the
first. The proof fails when the issue stage no longer lets a layer read a column that it has read
already, because a list that repeats a column within a layer then stalls the layer for good.
