Kyllini-LDPC formal proofs
==========================

Three properties of the block are proved with SymbiYosys on small harnesses in ``dv/formal``: one
completion per job, the bank reference counts (in two proofs, one per side of the reference ports)
and the preemption rules of the soft pool (in two proofs, the switch requests of the scheduler and
the spending of a protected core's credit). Every proof is complete. It runs k-induction with
the ``smtbmc`` engine and Yices, and passes only when both the base case and the induction step
pass. Each proof also has a cover task, which must reach the events that its assertions check, so
that assumptions which exclude every run cannot pass unnoticed. ``make formal`` runs the prove and
cover task of every proof, two at a time, and fails unless all of them end in a pass.

The prover takes immediate assertions and clocked assertions of a single expression, but no
implications or sequences, so the harnesses state each property as immediate assertions. The same
properties are written again as concurrent assertions at the end of ``kyl_job_table``,
``kyl_cfg_mgr``, ``kyl_sched_soft`` and ``kyl_sched_credit``, where every simulation checks them.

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
       runnable background context and no drain, and at most one core is protected for a share of
       128 or less
     - 4
   * - ``host_progress``
     - ``kyl_sched_credit``
     - once m = ceil(256 / (256 − t)) background iterations of a core have reached its credit since
       its last host iteration, the core credit is at or below zero, so the choice at the next
       preemption point picks a waiting host context; with ``soft_switch`` a host context beside a
       protected background context is requested after at most m background iterations
     - 3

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
     - the scheduler dispatches only an eligible job, and never one job to both pools in a cycle
     - Job table and hard-pool scheduler, section Scheduler
   * - job table proofs
     - recovery answers each read request once, for the job that it names
     - Job table and hard-pool scheduler, section Ladder
   * - job table proofs
     - a hard core ends each launch it took with one failed result or one ``out_done``, and the
       soft cores and the LLR generator end each soft launch with one failed result, return or
       ``out_done``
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
     - the share stays the same throughout, and no iteration ends in the first cycle after reset
     - one scheduling table; a pass needs a load before it

The payload RAM of the job table is replaced in these proofs by a model whose read data is chosen
freely at every read, except for the profile, binding and rejected fields, which are stored. Steps,
slots, time totals and decoder results are therefore arbitrary, which covers every ladder path
at once. The reference proof is split at the ``ref_inc`` and ``ref_dec`` ports. The table proof
shows that the ports behave as the configuration proof assumes.

The induction needs helper invariants, which are asserted and proved with the properties: a live
job is in exactly one queue, pipeline stage or unit, or is eligible, and the place fits its state;
every outcome of stage 2 moves the job to exactly one place; each queue's level agrees with its
pointers; the registered room of the completion queue is set only while the queue has a free
entry; and the followed fields of every live job match what its admission counted. The places
include the completion record in stage 3, which fits the done state, and the abort register in
front of the abort queue, which fits the aborting state. Without these two places the induction
step of both job table proofs fails from a state that the design reaches, and a bounded run from
reset fails the helper itself.

Not covered
-----------

The proofs are safety properties. That a live job is always in exactly one place shows that no job
is lost, but that each job reaches its completion is left to simulation. The proofs do not cover
the content of the ring writes, the slot releases or the time totals, nor a job count other than
4 on the job table.

The iteration length of a soft core is not proved. The soft core specification gives the length
of an iteration as its soft count plus scoreboard and layer-close stalls plus the drain of the last
layer, with the stalls measured per profile, so no cycle bound in terms of the circulant count is
stated that a proof could check. The start bound of the soft pool therefore rests on the measured
iteration length of the production profile.

The scheduler proof reads the scheduler's own records (context taken, host or background) and its
core credits. The core credit after the running pass is computed in the harness from the share of
the scheduling table, with the targets and limits of the soft-pool specification, and not taken
from the scheduler. The host progress proof holds one share throughout, and its concurrent form
in ``kyl_sched_credit`` starts its count again after a share swap. That a core takes the switch it
is asked for at its next preemption point is a rule of the soft core, which simulation checks and
no proof covers.

Run time
--------

``make formal`` ran its ten tasks, two at a time, in 4 min 1 s of wall time on a machine shared
with other work. Every task passed, and both job table proofs ended in a proof by k-induction.

.. list-table::
   :header-rows: 1

   * - Proof
     - Prove task
     - Cover task
   * - ``job_completion``
     - 102 s
     - 7 s
   * - ``bank_references_table``
     - 202 s
     - 8 s
   * - ``bank_references_config``
     - 13 s
     - 2 s
   * - ``soft_switch``
     - 41 s
     - 52 s
   * - ``host_progress``
     - 17 s
     - 1 s
