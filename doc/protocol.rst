Kyllini-LDPC soft pool protocol
===============================

Bank swaps, core drains and soft-core preemption act on the same jobs and caches from different
units. This section fixes the rules between them. They are checked by the model ``soft_pool`` in
``dv/rumur``, which ``make model`` runs.

Model
-----

The model holds two jobs, one profile with two banks, and two soft cores of two contexts each,
which is the smallest size at which two elections, a load and a swap meet. Its units are the job
table, the configuration manager with the profile store, the LLR generator and the soft cores.
Each unit changes its own state in one step. Results and returned jobs travel to the job table,
and fills travel from the profile store to a core, as messages that can be delayed without bound
and overtake one another. A message that its receiver does not expect in its present state is an
error.

Firmware can at any time submit a free job of either class, write the bank that is not current
while its reference count is zero, commit the other bank, drain a core and enable it again.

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
   * - progress
     - from every state all jobs can complete, and every drain can end

Rules
-----

The model passes with the following rules, which the units must keep.

#. A job that is loading into a context or suspended in one belongs to that context. It takes part
   in no election and is resumed only by its own core, whatever the class masks say.
#. A soft core holds at most one background context, so its other context is free for host work.
#. A host load that finds the LLR generator loading a background job cancels that load, empties
   the context and returns the background job to the job table in the same cycle.
#. A draining core first invalidates each context that it returns, which cancels a load into it,
   and only then returns the job. It never starts or resumes a background context. The soft-pool
   section keeps a host context that is loading or loaded on a draining core, to take over at the
   next preemption point; the model still returns every context that is not running, so that
   exception is not yet checked by it.
#. A core has at most one fill outstanding, because fill words name the core and not the context.
   A context whose fill is outstanding takes no election. A fill that ends in a context that was
   emptied or dropped meanwhile is discarded.
#. A commit drops the schedule caches tagged with the committed profile and bank only when that
   bank was written since it was last current. A commit back to an unchanged bank drops nothing,
   because that bank can have live jobs, and one of them can be decoding with its cache.

The model keeps no generation numbers. The reference counts and the commit drop alone keep every
decode on the content of its own bank, so the 8-bit generation of the interface is a second guard,
and its wrap is harmless.

Each of the rules 1, 3, 4 and 6 can be taken back by a constant of the model, and ``make model``
checks that each such variant ends in a counterexample.

.. list-table::
   :header-rows: 1

   * - Variant
     - Counterexample
   * - ``SUSPENDED_ELIGIBLE``
     - a preempted background job counts as eligible while its context still holds it, so a
       second core can elect it (ownership fails)
   * - ``HAND_BACK_BEFORE_CANCEL``
     - a drain returns a host job whose load is still running, and the load later completes into
       the emptied context (the LLR generator loads a context that is not loading)
   * - ``DROP_ON_EVERY_COMMIT``
     - a job bound to bank 0 is decoding, firmware writes bank 1, commits it and commits back to
       bank 0, and the second commit drops the cache under the running decode

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - States
     - Time on two threads
   * - ``soft_pool``
     - no error, every cover point reached
     - 3,825,250
     - 225 s
   * - each of the three variants
     - counterexample
     - 83 to 9,834
     - 1 s or less

Limits
------

The full model with class masks and with generation tags in the caches passed 10 million states
without an error but did not finish within five minutes, so both were taken out. Masks only gate
elections, and rule 1 keeps them away from held jobs. The model also leaves out the hard pool, the
soft-pool credit and its protection of one background context (a running background job may or
may not yield at any boundary, which covers both), iteration counts, aborts, the LLR-map and
retry-table banks (which follow the profile rules), and the word-by-word timing of loads and
fills. Because enabling a draining core ends its drain, the progress property for drains is weak:
that a drain reaches offline without help is left to the top-level tests below.

Top-level tests
---------------

Each counterexample and each race that the model covers becomes a test of the top-level suite.
Expected values come from the reference model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - commit back during a decode
     - a job of profile 0 bank 0 is decoding on a soft core and on a hard core; firmware writes
       bank 1, commits it, and commits bank 0 again before the decode ends
     - both decodes complete bit-exactly with the results of the reference model, and no fill
       request is made for bank 0 after the second commit
   * - drain during a host load
     - a host job is loading into a soft context; firmware clears that core's enable bit
     - the job completes once, on the other soft core; the drained core reports offline and
       raises the drain interrupt
   * - preempted job stays on its core
     - a background job runs on soft core 0 with soft core 1 free and allowed background work; a
       host job preempts it
     - the background job is not dispatched to core 1 while suspended, resumes on core 0 and
       completes once, bit-exactly
   * - drain with a suspended and a loading context
     - soft core 0 holds a suspended background job and a loading host job; firmware drains it
     - both jobs restart on core 1 with their iteration counts reset, and each completes once
   * - mask swap while suspended
     - a background job is suspended; firmware commits a scheduling table whose mask forbids
       background work on that core
     - the job resumes on its own core and completes once
