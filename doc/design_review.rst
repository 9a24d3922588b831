Kyllini-LDPC design review
==========================

The plan was reviewed before design work with only the requirements and the plan at hand, and a
second time later by reading the plan and the requirements alone. The change that protects the
background contexts of both soft cores above a share of 128 was reviewed once more in the same
way. A reading of the code of the soft-pool share and timing changes gave four findings. Registering
every signal between two units, and the read-level tracking engine, were reviewed once more in the
same way, which gave five more. The bound on the LLR generator's cancels and the
recovery rules for aborted and failed reads were reviewed from the requirements and the
specification alone, which gave the last section, with the starvation of background soft work
that the bound mends (K5) and a wait of a host fill found by its tests (K6). The fill bus of one
request line per soft context that mends K6 was reviewed from the specification and its code,
which gave K7. K3 and K4 have no fix, and their fix column gives what the specification now
states.
Each finding below is a case that failed on the plan or the code, the fix now in the specification,
and the test or run that covers it. Every covering test named here runs in ``make test``, except
the top-level tests of cross-page parity, which are not yet written, and the long form of the share
tests, which runs with ``KYL_LONG=1``. The runs
named here (the protocol and pipeline models, the hard sweep model, synthesis and the equivalence
check) are made outside CI by their own make targets.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A saturated soft-pool credit stops preemption on both soft cores, and an escalated host job
       waits about 8,000 cycles.
     - high
     - The credit grows only while background work waits and protects one core's background
       context at most; every other one yields at its next iteration boundary.
     - ``test_escalated_host_start``; the soft-pool monitor of the ``top_sched`` soft-pool tests
       (no more cores than the share protects keep background work beside a loaded host job,
       which is one core at a share of 128 or less); the soft-pool switch
       proof of Kyllini-LDPC formal proofs covers the switch requests and the protection limit,
       and the iteration length that the bound adds is not proved
   * - R2
     - A hard sweep where each column sees every earlier flip needs rotation, match, count and
       compare in one cycle, or stalls that miss the throughput target.
     - high
     - Flips reach the syndrome exactly D + K − 1 words later, K being the longest column in words
       (D = 6, so 6 on the production profile); the model and the core share the rule.
     - ``hard_core`` suite (bit-exact with D = 6); the hard sweep model run; synthesis of the
       hard core
   * - R3
     - Slots held through the sense time cannot sustain one codeword per 113 cycles, and background
       soft attempts can take nearly every slot.
     - high
     - First reads are transfers of pages sensed before submission; a background slot quota keeps
       a host floor.
     - ``test_throughput``, ``test_background_quota``, ``test_slot_quota_floor``
   * - R4
     - A stale packet, from before a reset or the tail of an over-long one, lands in a re-armed
       slot and decodes as another page.
     - high
     - Every request and beat carries slot, sequence number and epoch; mismatching beats are
       dropped and counted.
     - ``test_packet_faults``, ``test_abort``, ``test_long_packet_then_reread``,
       ``test_reset_in_traffic``
   * - R5
     - A suspended background job is elected by the other soft core and decoded twice; a drain
       returns a loading host job that the core still switches to; a mask swap strands a suspended
       job.
     - high
     - Loading and suspended jobs belong to their core and context and take part in no election;
       a drain invalidates a context before returning its job; masks apply to elections only.
     - protocol and pipeline models; ``test_suspended_job_and_mask_swap`` and the soft-pool monitor
       (suspended job, mask swap); ``test_preempted_job_stays_on_its_core``,
       ``test_drain_loading_host``, ``test_drain_loading_background``,
       ``test_drain_suspended_background``
   * - R6
     - Firmware resubmits an id as soon as the completion port shows it and finds it still live;
       a failed ring write completes a job twice.
     - medium
     - Entry, bank references and slots are freed as the record enters the completion queue; a
       ring write error stops the ring without a second completion.
     - ``test_resubmit_on_completion``, ``test_resubmit_on_ring_record``,
       ``test_ring_write_error``
   * - R7
     - A stale host winner in the pipelined election lets a free hard core take background work
       while host jobs wait.
     - medium
     - A per-cycle check for any eligible host job; a core that may serve host work takes no
       background job while one exists.
     - the scheduler's host-priority assertion; ``test_host_priority``,
       ``test_host_priority_release``, ``test_host_priority_bursts``; on the soft pool the
       host-first check of the soft-pool monitor
   * - R8
     - Under sustained host reads a three-slot request never sees three free slots at once.
     - medium
     - One three-slot request gathers at a time and takes freed slots until it holds three.
     - ``test_gathering_under_host_reads``, ``test_soft_host_burst_at_limit``
   * - R9
     - Per-cycle wait and execution counters for 128 jobs need one write per job per cycle.
     - medium
     - A timestamp per job and one update per event.
     - ``test_time_accounting``
   * - R10
     - Decisions banked by column parity collide when a column takes two words.
     - medium
     - Decisions in 1R1W memory.
     - ``test_heavy_columns``
   * - R11
     - An escalated host job waits for a background LLR load and then a whole iteration.
     - medium
     - Host loads have priority. A host launch puts back a background load that has not opened
       and cancels an opened one, except a kept load, which is a load of a job whose load was
       cancelled since the job's last finished load. The start bound allows for the rest of one kept load.
     - ``test_host_load_cancels_background_load``, ``test_escalated_host_start``,
       ``test_host_beside_kept_load``
   * - R12
     - Background jobs at their last iteration run the count pass and delay a host job again.
     - medium
     - The start of the count pass is a preemption point.
     - ``test_escalated_host_start``
   * - R13
     - With a 1,024-circulant background profile an iteration exceeds 1,000 cycles, so no
       boundary scheme meets the bound.
     - medium
     - The bound is stated for the production profile, as a formula of the background job's
       iteration length (Kyllini-LDPC soft pool, section Start bound).
     - specification; ``test_escalated_host_start`` on the production profile

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - With a background quota of 4, a background three-slot request that is held by the quota
       blocks every host single-slot grant until two other background jobs finish; with a quota
       below 3 it can never complete and later reads hang.
     - high
     - While the quota holds back a background gathering request, host single-slot grants go on;
       the quota register refuses values below 3.
     - ``test_slot_quota_register``, ``test_gathering_held_by_quota``,
       ``test_soft_quota_gathering``
   * - S2
     - The class-count rule never compares a scan job's age with relocation traffic, so the scan
       job starves; on the soft pool a steady host queue keeps background off free contexts even
       with positive credit.
     - medium
     - The count rule applies only between host and background; background classes compete by
       weight plus age; on the soft pool positive credit suspends the count rule.
     - ``test_background_aging_one_core``, ``test_background_aging_six_cores``;
       the share tests ``test_soft_share`` and ``test_soft_share_0`` to ``_255`` (background
       share of soft iterations under a steady host queue, and the aging bound at the shares of 32
       and 64, where the window covers it); ``test_background_wait_from_lower_limit`` (a background job that
       becomes eligible with the credit at its lower limit)
   * - S3
     - A host job placed beside the protected background context cannot start until the credit
       runs out, while the other core could have switched within one iteration.
     - high
     - Host work goes first to an idle core, then to a core with an unprotected background context.
     - ``test_escalated_host_start``
   * - S4
     - A hard core stops on a zero syndrome while a wrong flip is still on its way to the syndrome,
       and reports success with one wrong bit.
     - high
     - A zero syndrome counts only when no flip is pending, also at the sweep limit; the model
       follows the same rule.
     - ``test_stop_with_flips_pending``
   * - S5
     - Draining a soft core sends a loaded host job back to the table, and it restarts on the other
       core after the start bound.
     - medium
     - A loading or loaded host context on a draining core takes over at the next preemption point
       and finishes there; only background contexts go back.
     - protocol model (``DRAIN_HOLDS_HOST``); ``test_drain_loading_host``,
       ``test_drain_loaded_host_beside_background``
   * - S6
     - Two host soft-cache fills after a bank swap take 1,146 cycles on a one-entry-per-cycle fill
       bus, past the start bound.
     - medium
     - Four soft entries per profile-store word, host soft fills first on the bus, and the fill in
       the start bound.
     - specification; ``test_escalated_host_start`` (two host jobs at once on a newly committed
       bank)

Share over both soft cores
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - At a share of 240 with both cores protected, host jobs that converge in one iteration arrive
       about once an iteration. If the first iteration of a host context were free of the credit,
       every host iteration would be free, the credit would stay at its ceiling and background
       work would get about 128 of 256.
     - high
     - A protected core alternates by a credit of its own, and the first iteration of a host
       context counts against it like any other. The start bound is stated for host demand within
       the host part.
     - ``test_soft_share_quick_192``, ``test_soft_share_quick_240``, ``test_soft_share_quick_255``
       (host jobs that converge in their first iteration on both cores); the model's choice at
       every preemption point in every soft-pool test
   * - P2
     - Share 128, the credit at its ceiling, the background queue full and soft core 1 masked to
       host work and kept busy by it. A host job loaded beside the protected context of soft core
       0 waits on a pool credit that the host iterations of soft core 1 keep positive, so it never
       completes, its abort never takes effect and its bank is never freed.
     - high
     - The alternation of a protected core uses that core's own credit, so a host context there
       gets a bounded part of the core's iterations.
     - ``test_host_beside_protected_128``, ``test_host_beside_protected_120``
   * - P3
     - A protected core with no runnable background context (none, still loading, or cancelled by
       a host load) and a positive credit idles beside a ready host context.
     - medium
     - Such a core runs its host context.
     - ``test_host_beside_cancelled_load``; the idle check of the soft-pool monitor in every
       soft-pool test

Code of the share and timing changes
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Share 192 with soft core 1 masked to host work. Two cores are protected and each has the
       core target s, but core 1 can take no background work, so background work receives
       192 / 512 of the pool's iterations instead of the 255 / 512 that core 0 can carry.
     - medium
     - The protected-core count P and the core target follow the protectable cores, those that
       are enabled, not draining and allowed a background class. With one protectable core the
       target is min(2 · s, 255).
     - ``test_soft_share_160_core1_host``, ``test_soft_share_192_core0_host``,
       ``test_soft_share_255_core1_host``, ``test_soft_share_mask_swaps``;
       ``test_protection_follows_masks`` of the scheduler suite; the soft-pool switch proof
   * - C2
     - Share 0, or a window shorter than B · s / 128 iterations, under steady host soft work. No
       bound on a background job's wait was stated, and at share 0 a background job waited without
       end, although background work must never starve.
     - high
     - An age limit of 2^18 cycles on the background election key. An aged winner is placed
       ahead of host work on a core without a background context, whatever the credit, which
       gives a wait bound for every share and window.
     - ``test_background_wait_age_limit``; ``test_background_first_when_aged`` and
       ``test_host_first_below_age_limit`` of the scheduler suite; every background wait of the
       share tests judged against the credit bound or the age bound
   * - C3
     - The configuration manager looked up the current bank by a table id past the last table,
       and the profile store the retry offset by an index past the last re-read. Such a read gives
       an unknown in simulation and some value in silicon, and the equivalence proofs held only
       with the unknowns of ten units taken as free.
     - medium
     - Every array is sized to its index or padded, every register that an exclusive chain loads
       is written in a form without an unknown default, and a unit whose equivalence reference
       holds any unknown fails the check.
     - ``make equiv``
   * - C4
     - The job table releases the slots of a job whose read ended at a failed packet while packets
       into some of them are still outstanding. A slot freed before its packet ends would be
       re-armed under the tail of that packet.
     - low
     - The allocator holds such a slot release pending and frees it in the cycle after its packet
       ends. Two assertions of ``kyl_top`` check that no slot is free while a packet into it is
       outstanding (``a_no_release_while_packet_outstanding``) and that a slot is named with its
       packet outstanding only with the record of a job whose status is read error
       (``a_outstanding_release_after_read_error``).
     - the two assertions in every top-level suite; ``test_release_rules`` of the
       ``recovery_alloc`` suite; the failed-sensing tests of ``test_top_read_faults``, which enter
       the release-pending state

Registered unit boundaries and read-level tracking
--------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Hard core 0's spare buffer is empty. Host job H1 is sent to it, and in the next cycle H2,
       of earlier deadline, wins while core 0 still looks free through its registered status, so
       H2 is sent to the same buffer and one job is lost. The same holds for a soft context.
     - high
     - The scheduler marks every buffer and soft context that it dispatches to as taken in its own
       flops until the unit's registered status shows the load.
     - ``test_cores_freed_with_new_winners`` and ``test_one_word_codewords``; the scheduler's
       assertion that no buffer or context takes a second dispatch before its first load is seen;
       the election watches of ``test_recovery_ladder`` and ``test_random_traffic``
   * - B2
     - Job 17 is eligible and aborted in the cycle in which the scheduler, working from registered
       eligibility, sends it to a hard core. The table completes 17 and frees its slot and banks,
       firmware submits 17 again, and the old decode's result lands on the new job.
     - high
     - An abort of an eligible job clears its eligibility first and completes it only when the
       window from eligibility to a dispatch seen at the job table has passed with no dispatch. A
       dispatch in that window stands, and the abort takes effect at that step's end.
     - ``test_abort_around_election``; the one-completion proof and assertion of the job table
   * - T1
     - Window 1, step 1. Two ok completions of group 4 sensed at shift 0 enter in consecutive
       cycles. The first moves the shift to 1, and the second, already checked and forwarded,
       moves it to 2. A firmware write during the pipeline is overwritten by the decision.
     - medium
     - Every change of a group's shift makes each sample of that group still in flight stale, so
       a decision applies only while the group holds the shift that its sample was checked against,
       and a firmware write wins. Each pipeline stage compares its sample's group with the changes
       of the cycle. The change bit first planned for this was not kept, because a toggled bit
       matches again after two changes within one flight.
     - ``test_burst_window_one``, ``test_burst_larger_window``,
       ``test_firmware_write_around_decision``, ``test_interleaved_bursts``; the tracking proofs
       of Kyllini-LDPC formal proofs
   * - T2
     - Reset was said both to set and to clear the fresh flags. Cleared flags would take the
       accumulator RAM's power-up content and move a shift on one codeword.
     - medium
     - Reset sets every fresh flag, and a window read of a fresh group returns zeros.
     - ``test_first_sample_after_reset``
   * - T3
     - After a reset of the block the sequencers keep their last shifts. First reads are sensed
       at +2 while the block holds 0, every sample is stale, and the group never recovers.
     - medium
     - Reset sets every dirty mark, so the level-update port sends all 256 shifts once reset ends.
     - ``test_reset_with_shifts_in_traffic``

Cross-page parity and erasure-aware decoding
--------------------------------------------

Cross-page parity was reviewed once from the requirements and the plan, before its design work.
The feature is specified and not yet in ``kyl_top``. The top-level tests named below are planned in
the test plan, section Cross-page parity, and not yet written, so no finding of this section is
covered at the ports of the block. Only the part of X3 inside ``kyl_parity`` is covered, by its
unit suite.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - Stripe D1, D2 and parity page P = D1 XOR D2. The CRC-32 is affine, so P stores the CRC of its
       data XOR the CRC of D zero bytes. P reaches a zero syndrome, fails its CRC at every step as
       a miscorrection, runs the whole ladder and completes uncorrectable, so it can never be
       added or rebuilt.
     - high
     - The submission bit ``par_even`` marks the parity page of a stripe with an even data count,
       and the check then expects the CRC offset of the profile's byte count. An all-zero codeword
       passes that check, so a lost-read combine whose weight is 0 is rejected.
     - ``test_parity_stripe_even_odd``, ``test_parity_lost_read_weight_zero`` (not yet written)
   * - X2
     - A member's last three-sense decode reaches a wrong codeword (zero syndrome, bad CRC). Its
       stream is dropped as a miscorrection, the member is counted failed, and the combine applies
       the one-failure weight to an image that lacks the member.
     - high
     - The stream of the ladder's last decode (step 16) is committed whatever its CRC and counted
       failed. Only streams of steps that the ladder goes on from are dropped.
     - ``test_parity_member_last_miscorrects`` (not yet written)
   * - X3
     - A member's stream is committed, then the member is aborted while its writes wait for their
       responses and counts as lost, so the weight drops to 0 although the image is exact. Or a
       dropped stream ends with a DMA error and the member counts as added to an image that lacks
       it.
     - high
     - ``kyl_parity`` records what each member committed (added, failed or nothing), and the
       counts follow that record when the member's record enters the completion queue, whatever
       the completion status.
     - ``test_parity_abort_around_commit`` and ``test_parity_dma_error_after_commit_and_drop``
       (not yet written); the unit test ``test_counts_at_free`` of the ``parity`` suite covers the
       counts that follow the records in ``kyl_parity`` alone
   * - X4
     - Firmware rewrites a parity weight during a combine's load, or between a cancelled load and
       its reload, so one codeword is loaded with two weights.
     - high
     - The four weights are part of each LLR map and are bound with the map at admission.
     - ``test_parity_weight_bank_swap`` (not yet written)
   * - X5
     - The rebuild rate was planned as the hard pool's rate over the members of a stripe, but every
       rebuild also needs a combining soft decode, and two soft cores within the background share
       cannot keep up with small stripes.
     - medium
     - The rebuild rate is the lower of the hard pool's rate over the members per stripe and the
       soft pool's combining rate within its share, and both are measured.
     - ``test_parity_rebuild_rate`` (not yet written)

Kept loads and read recovery
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - Production profile, soft core 1 masked to background work. Background job J, whose first
       load was cancelled for a host launch, is placed again on soft core 0 context 0, and its
       kept soft-attempt load starts in cycle L. Escalated host job H is placed beside it at rank 1
       (a loading context is not runnable, so core 0 is not protected), and its launch reaches the
       generator in L. J's last column is taken in L + 235, and in L + 236 its context is loaded
       while context 1 still holds no job, because H's first column comes 9 cycles after its load
       starts. The core starts J, the switch to H is taken only once H loads and acts at J's first
       preemption point, L + 236 + 660, so H starts E + 896 cycles after it became eligible.
       B = E + max(T_it, T_llr, T_fill) is passed by the rest of the kept load, and 1,000 cycles
       are passed for E above 104 (for every E at the stated T_it of 760).
     - high
     - A switch naming a free context stands for a host job placed there whose load has not
       begun. While it is requested the core starts no background context on its own and suspends
       a running one at its next preemption point (Kyllini-LDPC soft core, section Contexts). H
       then starts once its load and fill end, and the kept load counts in T_llr and T_ahead of
       the start bound, not in T_it.
     - ``test_switch_to_placed_context``,
       ``test_switch_to_placed_context_at_preemption_point`` of the ``soft_core`` suite;
       ``test_host_beside_kept_load`` (host launches early, in the middle and late in the kept
       load)
   * - K2
     - A bank swap of the production profile makes every hard core request a fill of at least 154
       words. J's first load into soft core 0 context 0 takes column 0 and requests a background
       fill, which waits behind the hard fills in rotation and behind host soft fills. A host
       launch cancels the load, and the context is freed with the fill outstanding. J is placed in
       the same context and its kept load starts about 250 cycles later, but the core takes no
       column 0 while the context's fill is outstanding, so the kept load holds the generator for
       up to six hard fills, a host fill and its own fill, about 1,200 cycles. Every host load
       waits behind it, and T_llr of an escalated host job reaches about 1,430 cycles.
     - high
     - A host launch puts back a background load that has not opened, kept or not. The load is
       drained, queued again with its kept flag and started again after the host load, with no
       cancel pulse and no return (Kyllini-LDPC LLR generator, section Cancels and returns). Only
       an opened kept load makes a host load wait, for at most its rest.
     - ``test_put_back_held_at_column_0``, ``test_put_back_kept_held_at_column_0``,
       ``test_cancel_request_during_put_back`` and ``test_put_back_boundary`` of the ``llr_gen``
       suite; ``test_host_beside_kept_load_waiting_for_fill``
   * - K3
     - Kept soft attempt K streams from cycle L on the production profile. Escalated host jobs H1
       and H2 are placed on the two soft cores, which both have a place at rank 1, and launch in L
       and L + 5. H2's load waits for the rest of K (235 cycles) and all of H1 (236), and ends
       about 702 cycles after its launch, against the stated T_llr of at most 471. B = E + T_llr
       then stays under 1,000 only while E and the cycles that the three loads' reads wait for
       their banks add up to at most about 293, and those bank waits are not bounded.
     - medium
     - None. Kyllini-LDPC soft pool, section Start bound, now gives T_llr as at most 707 cycles
       with a kept load and a host load of the other core ahead, which leaves 53 cycles of bank
       waits before T_llr reaches T_it. It states that with two host loads of the other core
       ahead T_llr reaches 943 and B is not within 1,000 cycles behind a kept load with a fill.
       Bank waits remain unbounded.
     - specification; no test places two escalated host jobs behind a kept load
   * - K4
     - Delivered share, production profile. A host context ends and the next host context is
       loaded within E + T_llr = 240 + 471 = 711 cycles, now that a host load can wait for a kept
       load. The background context beside it runs passes of 660 cycles, so two of them start in
       that gap, and g = 1 + floor(711 / 660) = 2, not 1. With g = 2 and N = 2,048 the bound of
       the section Delivered share is 168.6 iterations, or 0.082 of N, so the stated tolerance of
       0.05 no longer follows. The test plan still takes T_llr with a cancel (242).
     - medium
     - None. Kyllini-LDPC soft pool, section Delivered share, now derives g = 2 from T_llr = 707,
       and with it a bound of 0.082 · N for Q = 2 and 0.081 · N for Q = 1 at N = 2,048. It states
       that this derivation does not reach the 0.05 · N that the section asks of b / N.
     - specification; the long form of the share tests takes g = 2 in its tolerance and has not
       been run with it
   * - K5
     - Fourteen host soft attempts of a 512-bit code, which converge in one or two iterations, stay
       live, each completion followed by a new one, beside a background soft attempt of the
       production profile. Every host launch cancelled the streaming background load, so every
       load of the background job was cancelled and the job was never decoded.
     - high
     - The LLR generator keeps a mark per job. A background load of a job whose load was
       cancelled since the job's last finished load is kept, and a host launch waits for it once
       it has opened, so a job is cancelled for a host launch at most once between two finished loads
       (Kyllini-LDPC LLR generator, section Cancels and returns).
     - ``test_background_beside_short_host_stream`` and ``..._split_masks``;
       ``test_kept_background_load``, ``test_marks_of_cancel_requests``,
       ``test_host_behind_kept_load`` and ``test_random_relaunch`` of the ``llr_gen`` suite; the
       kept-load check of the soft-pool monitor in every soft-pool test
   * - K6
     - Just after a commit of the production profile, hard fills keep the fill bus busy.
       Background job J opens its load in soft core 0 context 0, and its background fill waits on
       the bus behind the hard fills. A host launch for soft core 1 cancels the load, J is placed
       in context 0 again, and escalated host job H is placed in context 1. The put-back lets H's
       load run at once, but the core requests H's fill only once the fill of context 0 has ended,
       so H starts 1,124 to 1,318 cycles after it became eligible. T_fill of the start bound
       counts only the rest of one fill already on the bus.
     - high
     - Each soft context requests its fill on a line of its own, and the profile store grants a
       host soft line ahead of every other line when the current fill ends (Kyllini-LDPC
       configuration path, section Fill bus), so a host fill waits only for the rest of the fill
       on the bus and for host fills ahead of it.
     - ``test_host_beside_kept_load_waiting_for_fill``, ``test_host_fill_beside_waiting_background_fill``;
       ``test_host_line_beside_waiting_background``, ``test_answer_in_last_word_cycle`` and
       ``test_host_fill_after_background_last_word`` of the ``soft_core`` suite; the
       ``profile_store`` suite
   * - K7
     - With one line per context, a background load of soft core 0 context 0 streams while its
       fill request waits behind the hard fills. A host launch for soft core 1 cancels the load,
       and context 0 is free with its request still raised. An escalated host job placed on the
       idle soft core 0 takes context 0, whose load cannot open until that fill of no job has
       ended, and starts 1,035 to 1,272 cycles after it became eligible.
     - high
     - A soft context freed while its fill request is unanswered drops the request. The line
       stays low for two cycles, an answer in them streams a fill that the core writes nowhere,
       and the context takes a load once they have passed (Kyllini-LDPC configuration path,
       section Fill bus).
     - ``test_host_in_context_freed_with_waiting_fill``; ``test_cancelled_background_drops_line``,
       ``test_dropped_line_answered`` and ``test_yielded_background_drops_line`` of the
       ``soft_core`` suite
   * - F1
     - ``SLOT_QUOTA`` 64. Sixty-two host jobs hold 62 slots with their packets held
       back, host soft attempt Y gathers the last two slots and waits for a third, and host soft
       attempt X waits behind it. An ``ABORT`` of X is taken. X requests nothing, but it is
       dropped only once it becomes the gathering request, so it completes only after a held packet
       ends and Y takes the freed slot, although it has requested no packet and its next step
       boundary has passed.
     - medium
     - A three-sense read that has taken no slot waits as a bit per job, and an abort drops it
       through the same pick as a waiting single-slot read, wherever it is in the gather queue
       (Kyllini-LDPC slots, ingest and sense buffer, section Aborts and failed packets).
     - ``test_abort_gathering_behind_another``; ``test_abort_of_waiting_soft_attempt_and_reread``
       and ``test_abort_and_failure_traffic`` of the ``recovery_alloc`` suite
   * - F2
     - Jobs 3 and 5 wait for slots and are aborted two cycles apart. The pick register takes 3 and
       drops it in cycle d. In d it takes the lowest job whose flop is set, and the flop of 3 still
       shows cycle d − 1, so it takes 3 again. Either 3 is dropped a second time, a second read
       end and a second completion, or 5 is dropped in d + 2, while the stated timing drops it in
       d + 1, the first cycle in which no other waiting read is dropped.
     - medium
     - The pick takes the lowest job whose flop is set other than the job it drops in that cycle,
       and the drop clears the job's waiting bit, so reads are dropped one per cycle and each once
       (Kyllini-LDPC slots, ingest and sense buffer, section Aborts and failed packets).
     - the assertions ``a_drop_once`` and ``a_drop_not_repicked`` of ``kyl_recovery_alloc`` and
       ``a_cancel_outstanding`` of ``kyl_recovery``; ``test_abort_of_waiting_reads`` and
       ``test_abort_and_failure_traffic`` of the ``recovery_alloc`` suite
   * - F3
     - Host reads of jobs 5 and 9 wait for slots, 5 first. 5 is aborted and dropped, and its
       entry stays in the host queue. 5 completes and is submitted again with ``start_step`` 0,
       after 9's read joined. Its read takes over the old entry and is granted before 9, while the
       algorithms document, section Slots, grants each class in order of request. Had the old
       entry reached the head first, 5 would go after 9.
     - low
     - The take-over is the rule. A read of an id submitted again takes over the dropped read's
       entry and its place while that entry still waits in the same queue with the same class,
       also in the cycle in which the entry is at the head (Kyllini-LDPC slots, ingest and sense
       buffer, section Aborts and failed packets), and the algorithms document, section Slots,
       names it beside the order of request. A new read at the end of the queue would leave the
       dropped entries of an id that is aborted and submitted again without bound to fill the
       queue.
     - ``test_abort_then_same_id_host``; ``test_abort_of_waiting_reads`` of the
       ``recovery_alloc`` suite
   * - F4
     - The sequencer holds ``sreq_ready`` low and the sense request FIFO is full. Job X's decode
       at step 2 fails and its re-read of step 3 waits in the re-read queue. X is aborted. Once
       the FIFO drains the re-read is issued, because a re-read is issued whatever the mark, and
       X completes only after that packet ends, so an abort starts a sensing.
     - low
     - A re-read that waits in the re-read queue is dropped as the other waiting reads are, with
       the slot its job holds, and no slot is granted while a re-read head waits for its drop
       (Kyllini-LDPC slots, ingest and sense buffer, section Aborts and failed packets).
     - ``test_abort_of_waiting_soft_attempt_and_reread`` and ``test_abort_and_failure_traffic``
       of the ``recovery_alloc`` suite
