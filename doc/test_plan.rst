Kyllini-LDPC test plan
======================

The top-level testbench drives ``kyl_top`` at its ports only and predicts every result with a
transaction-level model of the block written from the interface and algorithms documents. The
model decodes the data of each read with the hard decoder model, the soft decoder model with the
job's LLR map and the post-decode check, so the expected completion, host data and sense requests
of a job follow from the bits the testbench sent. The testbench finds the soft pool by the job
table's ``soft_eligible`` vector at the top and models the soft steps of the ladder.
Tests are cocotb coroutines on fixed seeds. They run on the simulator and are kept free of
simulator-specific calls, so the same suite also runs on Verilator for coverage.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Driver or monitor
     - Function
   * - submission
     - submission driver
     - ``kyl_sub_t`` transfers with random gaps; a resubmission can be driven on the cycle after a
       completion is seen
   * - completion
     - completion monitor
     - random ``cpl_ready``; every record is compared with the model
   * - sense request
     - sequencer model
     - random ``sreq_ready``; each request is checked against the next step of its job and
       answered with one packet
   * - level update
     - level-update monitor
     - ``lvl_ready`` high, random or held low; every offer is checked against the tracking
       model and every transfer is kept as the sequencers' shift of its group
   * - AXI4-Stream
     - stream source
     - one beat per frame, so packets of up to 16 channels interleave beat by beat; ``tuser`` is
       the request's tag; random ``tvalid`` gaps
   * - AXI4 write
     - write RAM and write monitor
     - random stalls on AW, W and B; injected SLVERR or DECERR on chosen bursts
   * - APB
     - APB master and access monitor
     - every access is checked for ``pslverr`` and read data against the register model in the
       cycle it completes

The sequencer model serves each read from a stored codeword, either with independent bit errors
at a rate per read offset or through the threshold-voltage NAND channel. It can hold a packet
until a test releases it and can send it short, long, with ``read_fail``, preceded by a copy with a
wrong epoch or sequence number, or followed by a duplicate. A transfer model of 16 channels, one
beat per 16 cycles each, sets the arrival times in the throughput test.

The threshold-voltage channel stores a codeword on one page of a TLC word line whose eight states
are Gray-coded. State means lie 1 V apart, every state has the same sigma except the erased state,
which is 1.5 times wider, and the default read levels lie midway between the states where the
page's bit changes. An offset index of the retry list moves every read level of the page by 20 mV
a step. The sequencer's level step is 25 mV. A request is sensed at the levels of its offset index
moved by ``level_shift`` level steps, and a transfer-only first read at the shift that the
level-update port last delivered for the job's group. Retention drift is given per tracking group
as a signed whole number of level steps by which every state of the group's word lines has moved.

The tracking tests store their codewords on the upper page, which has one read level with bit 1
below it, as the sign convention of the interface document assumes. The middle and lower pages
have read levels with bit 1 on either side, so a drift of every state moves their corrections in
both directions alike. The sigma is 0.1885 V, which gives a raw bit error rate of 1e-3 at the best
level. From the Gaussian tails the channel model gives, for every drift and shift, the rate of 1
read as 0 and of 0 read as 1, the shift with the fewest expected raw errors and the mean
``corr_0to1`` and ``corr_1to0`` of a successful decode. For the production profile (38,912 bits)
these figures are:

.. list-table::
   :header-rows: 1

   * - Drift (level steps)
     - Best shift
     - Corrections of a read at shift 0 (0-to-1, 1-to-0)
     - Corrections at the best shift
   * - 0
     - 0
     - 38.9 (19.5, 19.5)
     - 38.9
   * - +1
     - +1
     - 41.6 (28.6, 13.0)
     - 38.9
   * - +2
     - +2
     - 49.9 (41.3, 8.6)
     - 38.9
   * - +3
     - +3
     - 64.4 (58.8, 5.6)
     - 38.9

A negative drift gives the same figures with the two directions exchanged and the sign of the
best shift inverted. ``python3 dv/model/runs/self_check.py`` checks the best shifts and compares
the directed error counts of 400,000 cells at four shifts with these rates.

Every test also checks the following, on every transfer.

* Each admitted job completes exactly once and every field of its record matches the model. Wait
  and execution cycles are checked against bounds from the testbench's own event times (below).
* Every sense request carries the job's die, page, offset of its current step, bound level shift,
  sense index 0, ``transfer_only`` on the first read only, the packet length of the bound profile
  and the current epoch. The soft attempt asks for sense indices 0, 1 and 2 at offset 0, in any order, into three
  different slots. A job's re-reads use its slot, a slot is never armed while a packet into it is
  open or while another live job whose completion the model has not decided holds it, and the
  sequence number of a slot grows by one per request. A job at the soft attempt holds no slot of
  its earlier steps once its step has moved on, because its read event releases that slot before
  the first of the three sensings is requested.
* Every AXI burst has size 6, INCR, cache 0011, protection 000, a 64-byte aligned address, at most
  16 beats for data, no 4 KB crossing and ``wlast`` on its last beat. Data beats lie in the buffer
  of a live job and match the model's decision, with the strobes of the last beat cut at the end of
  the data. A job with status ok has every beat written once and every response in before its
  completion, and the host buffer holds its user data and metadata.
* Ring records hold the completion record, zero padding and the phase bit at the next entry, in the
  same order as the completion port. No ring write is valid on AW while four earlier ring writes
  wait for their responses, a response returning in that cycle included, because a ring write is
  not offered to the write master at the in-flight limit.
* While ``rst_n`` is low every ready and valid output is low, and the testbench's own inputs never
  change while they wait for ready.
* After the traffic of a test, every counter, ``SLOT_STATUS``, ``BANK_STATUS`` and the reference
  count of every bank read as the model predicts, and no completion or sense request follows.

``test_recovery_ladder`` also watches nets of ``kyl_top`` named in Job table and hard-pool
scheduler, section Ports (``hard_eligible``, ``soft_eligible``, both dispatch ports,
``core_free``, ``dispatch_pending``, ``core_enabled`` and ``core_draining``), with the
soft-context probes. It checks the three rules below on every cycle, ``test_ingest_rate`` checks
the first and ``test_random_traffic`` the second.

* ``s_axis_tready`` is high in every cycle out of reset, as Kyllini-LDPC slots, ingest and sense
  buffer, section Ingest, states for the shipped build, so a stream offered with ``tvalid`` held
  high moves one 64-byte beat per cycle, the 25.6 GB/s of 16 channels at 1.6 GB/s.
* The election latencies of Job table and hard-pool scheduler, section Scheduler, hold at the
  dispatch ports, which carry the dispatch as the job table sees it. When a hard core has been
  free for an election (``core_free`` and its enable bit high, no dispatch pending, and
  ``dispatch_pending`` seen high and low again since its last dispatch) and a job hard-eligible for at least 7 cycles, and no hard
  dispatch was made in the 6 cycles before, the cycle carries a dispatch. While a host job is
  hard-eligible only host jobs count, with 5 and 4 cycles, and no background job may be
  dispatched. An idle soft core (enabled, not draining, no dispatch pending, both contexts free)
  gets a soft dispatch under the times of 7 and 6 cycles, a host job first whenever one is
  soft-eligible. Every dispatch names a job that was eligible in the cycle before it, and a
  background job only when no host job was. The latency from eligibility or a free core to each
  dispatch is printed.
* From the cycle a job's sense request is taken to the end of its last packet, no hard or soft
  dispatch names the job and it is in neither eligibility vector. No soft context holds the job
  in the cycle its request is taken, and a context can take it later only by a soft dispatch.

Time accounting
~~~~~~~~~~~~~~~

For each decoded step the execution total must be at least the load (one cycle per slot word),
the syndrome build and the sweeps reported, plus the span of the step's data writes. A soft decode
adds its load (one cycle per block column) and one cycle per circulant for every iteration, and for
the count pass when no iteration was clean. Wait plus
execution must not exceed the time from the last beat of each read to the end of its step, and
must cover, within 16 cycles, the time from the last beat of a read to the last write response of
its output. The interface document counts wait time from the end of a read, 2 cycles after its
last beat, so this bound holds under any load; it is applied in the time-accounting test.

Two events of one job that reach the job table in consecutive cycles are tested by sweeping an
``ABORT`` write, one cycle at a time, across the arrival of the job's read end, failed hard decode
or soft return, on a testbench with every port ready and a fixed sense time. An abort that comes
no later than the event's write to the table completes the job at that event, with the event's
totals. A later one finds the job waiting, and its wait plus execution must equal the cycles from
the read's end to the abort, within the 2 cycles of the read's end and one cycle of sampling. The
abort adds only wait, so the execution total must be the same in every trial of a sweep, and the
read's end must lie the same number of cycles after its last beat in every late trial. A totals
write that a following event of the same job does not see shows up as a changed execution total
or a wait counted from an old timestamp. A test fails unless its sweep has early trials at two
consecutive delays followed by late trials at the next two, because only then has the abort landed
in the cycle before, the cycle of and the cycle after the event's write. The read end and the soft
return of one job cannot reach the table in consecutive cycles, because a soft dispatch and its
launch lie between them. A return a few cycles after its dispatch is made by draining both soft
cores at a delay swept across the dispatch, and the returned job must show the wait of a job that
decodes undisturbed.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Stimulus
     - Covers
   * - ``test_register_reset_values``
     - every register read after reset, read-write patterns, the time base over 100 cycles
     - register table, reset values
   * - ``test_control_outputs_known``
     - 200 idle cycles after the first reset and after a second one, checked every cycle
     - every valid, ready, ``apb_pslverr`` and ``irq`` known after reset, also on the netlist from
       unknown values (``make gate-sim``)
   * - ``test_smoke``
     - one error-free production codeword
     - data path end to end
   * - ``test_all_job_ids``
     - ids 0 to 127 at once in mixed classes, light errors
     - admission, job table
   * - ``test_rejected_and_duplicate``
     - jobs before any profile is loaded, each rejection rule and its boundaries, two duplicates
       of a job with held data
     - admission rules, ``ERR_STATUS``, ``ERR_JOB``, ``CNT_DUP_ID``, error interrupt
   * - ``test_resubmit_on_completion``
     - each id submitted again on the cycle after its completion is seen, three rounds
     - R6
   * - ``test_recovery_ladder``
     - clean and failing reads over retry lists of 0 to 15 offsets, start steps 2, 3, 15 and 16,
       miscorrections then a good re-read, miscorrections at every step
     - recovery ladder, ``miscorrections``, ``final_step``
   * - ``test_interrupts``
     - coalescing by count (0, 1, 4) and by timer, a drained core
     - ``IRQ_STATUS``, ``irq``, drains
   * - ``test_packet_faults``
     - short, long, failed, stale (epoch and sequence) and duplicate packets; a short re-read
     - packet end rules, ``CNT_TAG_DROPS``, ``CNT_READ_ERRORS``, R4
   * - ``test_abort``
     - aborts at a held first read and a held re-read, the data arriving later, a copy of the
       packet after the slot was reused, aborts of ids that are not live
     - abort, R4
   * - ``test_long_packet_then_reread``
     - 63 slots held; the tail of an over-long packet arrives after its slot was armed for another
       job's re-read
     - R4
   * - ``test_ingest_rate``
     - a held packet in each of the 64 slots, all released at once over 16 channels
     - one beat per cycle on the stream, ``s_axis_tready``
   * - ``test_slot_exhaustion``
     - 128 host jobs with held data
     - 64 slots, ``SLOT_STATUS``
   * - ``test_background_quota``
     - background jobs beyond a quota of 8, host jobs past them, the quota raised
     - slot quota, host floor, order of grants, R3
   * - ``test_sixteen_channel_interleave``
     - 96 packets over 16 channels without gaps
     - beat interleaving
   * - ``test_host_priority``
     - 30 host and 20 background jobs eligible while every class mask is clear, then every mask
       set at once
     - R7, masks
   * - ``test_deadline_order``
     - ten host jobs on one hard core
     - deadline election
   * - ``test_six_hard_cores_busy``
     - twelve sweep-limit decodes on six cores and on one
     - all six hard cores busy, ``CORE_ENABLE``
   * - ``test_time_accounting``
     - lone jobs, a queue on one core, re-reads with a long sense time, bursts of 64 and 128 reads
       arriving together
     - R9
   * - ``test_background_aging``
     - a weight-0 scan job against a stream of relocation jobs of weight 64 on one core
     - background aging, S2
   * - ``test_commit_validation``
     - every header refusal, the boundary values that pass, commits of the other tables and back
       to a referenced bank
     - commit rules, ``BANK_STATUS``
   * - ``test_profile_rewrite_between_jobs``
     - one bank rewritten with another code of the same size and committed again, on one core
     - generation, schedule cache
   * - ``test_bank_swaps_under_traffic``
     - profile, retry and LLR banks swapped under random traffic with submissions straddling
       each commit, cores drained and restored. The traffic holds while a swap waits for the bank
       it writes to lose its references
     - binding at admission and in the cycle of a commit, reference counts, drains
   * - ``test_four_profiles_resident``
     - four profiles of Z = 64, 128 and 256 loaded at once, two in bank 0 over an older code and
       two in bank 1; six jobs on each, interleaved: clean, hard-corrected, sent to the soft
       pool and with a bad CRC
     - four resident profiles, binding of each job to its own profile and bank
   * - ``test_throughput``
     - 200 production codewords at RBER 1e-3 from the NAND channel, 16 channels
     - 36 user bytes per cycle, R3
   * - ``test_random_traffic``
     - random classes, codes, error rates, retry lists, start steps and packet faults, stalls on
       every port
     - all of the above together
   * - ``test_dma_error``
     - SLVERR and DECERR on data writes, also in the middle of a 67-beat output
     - DMA error, ``CNT_DMA_ERRORS``
   * - ``test_miscorrection_with_write_error``, ``_decode_error``, ``_later_burst_error``
       (module ``test_top_miscorrections``)
     - three jobs in turn whose step-0 read has a wrong CRC and whose re-read is clean, an error
       response on the hard output of the first, the one-sense output of the second and the
       re-read output of the third; SLVERR, DECERR, and SLVERR on the second burst of an output
       split at a 4 KB boundary
     - a miscorrection whose own write fails is counted in ``miscorrections`` and
       ``CNT_MISCORRECTIONS``
   * - ``test_ring``
     - a ring of 4 entries not consumed, then consumed two at a time over several wraps
     - ring full, ``RING_TAIL``, phase bit
   * - ``test_apb_refusals``
     - undefined addresses, writes to read-only registers and counters, refused values, locked
       ring registers, table stores to the current bank, outside a table and to a referenced bank,
       partial strobes
     - ``pslverr`` rules
   * - ``test_reset_in_traffic``
     - reset with jobs, packets and writes in flight; a submission and an APB write in the first
       cycle after release; packets of the old epoch that match new requests in slot, sense index
       and sequence
     - reset, R4
   * - ``test_resubmit_on_ring_record``
     - each id submitted again on the cycle after its ring record is written, the port slow
     - R6
   * - ``test_ring_write_error``
     - SLVERR on a ring write with three later ring writes in flight and the next record waiting,
       made by holding the port and then the write responses; the ring cleared and restarted
     - R6, ring stop, stale ring writes (exactly the three in flight, because the next record's
       write is not offered at the in-flight limit), no job completed twice, ``RING_STATUS.ENTRY``
   * - ``test_ring_error_while_disabled``
     - SLVERR on a ring write whose response is held until ``CTRL.RING_EN`` has been cleared,
       then ``RING_EN`` set again and four more jobs
     - ``ERR_STATUS.RING``, the error interrupt and ``RING_STATUS.ENTRY`` set without
       ``RING_STATUS.STOPPED``, ``RING_TAIL`` left at the failed entry, writing resumed there
   * - ``test_ring_offered_write_at_error``
     - SLVERR on the only ring write in flight while the next one waits behind a data burst held
       by the W channel
     - ring write error while the next ring write is offered, which goes out once as a stale write
       to the entry after the failed one
   * - ``test_short_mixed``
     - twelve jobs of the four classes on a small and the production profile, one rejected and
       one that needs a re-read, the ring on, a 15,000-cycle watchdog
     - data path end to end, quickly, for the mutant table
   * - ``test_crc_padding``
     - two small codes whose user data and metadata end 12 and 24 bytes short of a whole beat,
       clean, corrected and with a bad CRC
     - the padding steps of the CRC check that the shipped codes leave unused
   * - ``test_abort_waiting_for_soft_core``
     - four jobs that fail their hard decode with both soft cores offline, aborted while they
       wait for a soft core
     - the completion of an aborted job describes its hard decode exactly
   * - ``test_soft_attempt_start``
     - four jobs that start at the soft attempt, from clean to hopeless
     - the three sensings of the soft attempt, quickly
   * - ``test_reset_between_jobs``
     - three resets with the block idle after a job, each followed by new tables and jobs
     - reset of the post-decode check and CRC pipeline between streams
   * - ``test_result_then_abort``
     - a failed hard decode with both soft cores offline, the abort swept across its result
     - totals after a failed decode and an abort in consecutive cycles
   * - ``test_read_done_then_abort``
     - every class mask clear, the abort swept across the end of the job's first read
     - timestamp of a read end seen by an abort in the next cycle
   * - ``test_soft_attempt_read_then_abort``
     - a job at the soft attempt with both soft cores offline, the abort swept across the end of
       its three sensings
     - the same for the soft-ready state
   * - ``test_soft_return_then_abort``
     - a background soft attempt drained off its soft core, the abort swept across its return
     - totals after a soft return and an abort in consecutive cycles
   * - ``test_dispatch_then_return``
     - a background soft attempt, both soft cores drained at a delay swept across its soft
       dispatch and the job aborted at once
     - totals of a return a few cycles after its dispatch (wait as an undisturbed job's)
   * - ``test_totals_past_sixteen_bits``
     - every class mask host only, a background job aborted 65,836 cycles after its read's last
       beat, and a host job whose write responses are held as long
     - wait and execution parts that carry into the high halves of the totals
   * - ``test_abort_first_read_waiting``, ``test_abort_read_behind_others``,
       ``test_abort_background_read_waiting``, ``test_abort_first_reread_waiting`` (module
       ``test_top_read_faults``, as the four rows below)
     - every slot held by 64 host reads whose packets the sequencer keeps back; host and
       background jobs wait for a slot with their first read or, submitted at steps 1 to 3, their
       first re-read; 200 cycles later a job at the head of its queue or behind others is aborted
     - a read that waits for its slot requests nothing once its job is aborted, and the job
       completes aborted with no decode within 16 cycles of the ``ABORT`` write; the other reads
       are served once each, host first and each class in order of request
   * - ``test_abort_then_same_id_background``, ``test_abort_then_same_id_host``
     - the same, with the aborted id submitted again in the cycle after its completion is seen, as
       a background or a host job
     - the new job is served once in its class, in the dropped read's place when it takes over
       that read's entry
   * - ``test_abort_gathering_without_slot``, ``test_abort_gathering_behind_another``
     - a host soft attempt aborted while it waits for its first slot at the head of the gather
       queue, a host read behind it; or the second of two waiting soft attempts aborted
     - the same rule for a soft attempt before its first slot, at the head of the gather queue
       or behind it
   * - ``test_last_slot_sensing_failed``, ``test_last_slot_sensing_short``,
       ``test_last_slot_sensing_long``, ``test_two_slots_sensing_failed``
     - 63 slots held; sensing 0 of a host soft attempt in the last slot has ``read_fail`` on its
       first beat, is one beat short or one beat long, with three host reads queued behind it.
       Or 62 slots held, and sensing 1 fails while sensing 0 is held
     - completion with a read error within 16 cycles of the failed packet, no further sensing,
       and the failed sensing's slot serving the three host reads in order
   * - ``test_failed_sensing_0``, ``test_failed_sensing_1``, ``test_failed_sensing_2``,
       ``test_short_sensing_1``
     - 61 slots held; one sensing of a host soft attempt fails at once and the other two return
       1,500 cycles later; three host reads, their packets held, follow its completion
     - the same completion, each slot granted again within 40 cycles of the end of the packet
       into it, and host reads in those slots that decode their own data

The soft-pool findings are covered by the soft-pool sections below: R8 also by
``test_soft_host_burst_at_limit``, S1 by ``test_soft_quota_gathering``, and R5 and S5 by the
``top_drain`` suite. R2, R10 and S4 are covered by the hard-core tests, and S1 also by the quota
refusals of
``test_apb_refusals``.

Cover points
------------

The cover points are counted at the ports by the testbench. Each bench keeps a counter of named
scenes, and ``dv/tests/common/kyl_cover.py`` writes the first count of each name in a test to
``cover_points.txt`` in the test's result folder. Most names are taken from what the benches
already compare: every completion that matches the model in every field gives its status, the
ladder steps its job went through (by class), a successful decode with a bad CRC and its number of
re-reads; APB reads that match the model give a slot quota reached, all slots held, a full or
stopped ring and dropped stale beats; refused table stores give their reason; the context probes
of the soft cores give preemptions, cancelled loads, Z changes on one core, host placement and
the context states at each drain and commit. A few scenes that only a test knows are named by
that test where its stimulus has reached them. An aborted job gives no ladder step and no bad CRC,
because the model decodes a read when it arrives and cannot tell which of those decodes the block
ran before the abort. ``make coverage`` sums the points of every simulation of the run against
``dv/coverage/cover_points.txt``, which names the points that verification needs and the recorded
names that hit each one, and fails when a point is not hit.

.. list-table::
   :header-rows: 1

   * - Group
     - Points
     - Observed by
   * - corner cases of the requirements
     - 6
     - commits while a context is suspended, aborts before a re-read's packet, bad CRCs of
       successful decodes, Z of consecutive loads on one core (hard-core suite and soft-core
       probes), ``test_soft_host_burst_at_limit``
   * - design review findings
     - 22, one per row of the first and second reviews and of T1 to T3 of the third
     - the scene of the covering test or bench check, as named in the list. The other rows of
       the later reviews have no cover point
   * - job class and ladder step
     - 20
     - the model's step records of matched completions: first read and re-read, each with its
       hard and one-sense decode, and the soft attempt, for each of the four classes
   * - completion status
     - 6
     - matched completions
   * - drain of a soft core
     - 6
     - the context states at the ``CORE_ENABLE`` write: idle core, and a context loading, loaded,
       running, suspended or unloading
   * - soft pool and slots
     - 4
     - preemption at an iteration boundary and at the start of the count pass (iteration pulses
       of the context against the job's budget), a cancelled background load, the slot quota
   * - read-level tracking
     - 6
     - a submission admitted in the cycle of a shift change, a shift clamped at both limits, a
       window of 255, the level-update port held while groups change, changes merged while they
       wait for the port, and a first read corrected by its one-sense soft decode as a sample
   * - earlier points of this plan
     - 17
     - bursts split at 4 KB and 16 beats, a write error after the first burst, the tail of a long
       packet and an old-epoch beat, submissions in and after a commit's cycle, all slots and ids
       in use, six hard cores busy, 15 re-reads, ring full, wrap and stop, and each reason of a
       refused table store

Interpretations
---------------

The interface document now settles the final step, decoder, iterations and syndrome weight of every
status, the correction counts (defined for status ok only), DMA error over a failed CRC, the ring
writes in flight, the ring writes at the in-flight limit and in the cycle of a failing response,
and ``RING_STATUS.ENTRY`` after a stop. The model still accepts these readings:

* An abort that meets a decode in flight may complete with the status that decode decides. With
  soft cores the decoder, iterations, syndrome weight and final step of an aborted job may be those
  of any decode of its last read, hard or soft, because the testbench cannot see which boundary
  read the mark. The soft-pool abort test still requires status aborted.
* Ring writes may run ahead of ``RING_TAIL``; each write goes to the entry after the previous
  write, also a stale write after a failed one, because a write offered before the failing
  response keeps its data while it waits.

Long runs
---------

With ``KYL_LONG=1`` the bank-swap test makes 200 swaps and 20 core drains, as the acceptance
criterion asks, and the random test runs 1,200 jobs. Both tests give every page its whole soft
budget. In the regular suite the 24 swaps with 4 drains take about 150,000 cycles and ten minutes,
and the 300 random jobs about 260,000 cycles and 20 minutes.

Scheduling, banks and drains
----------------------------

The ``top_sched`` suite checks the hard-pool election, the configuration banks and the core drains
at the ports, on the same testbench and block model. Dispatch is not seen at the ports, so each
single-step job is placed in time from the end of its packet, its ``wait_cycles`` and the fewest
cycles that a hard core can hold it. The wait counts from the read's end, so the dispatch of such a
job is exact. Its eligibility is not, and the host-first check takes each host job as waiting only
from the latest cycle at which it is certainly eligible, derived from the rules of Kyllini-LDPC job
table and hard-pool scheduler, section Event pipeline, and the port events around its read, to its
pick. A background pick inside that window, for a class that no enabled core takes without also
allowing host work, is a violation. The check logs the host jobs it judged, the cycles of their
windows and the background picks compared with them. Soft work beside a read loosens the bound a
great deal, so the stimulus of a test that needs judged windows keeps every decode in the hard
pool. Every background sense request is judged against ``SLOT_QUOTA``. A failed hard decode goes on to the soft steps, so the long hard decodes of these
tests come from pages that the hard decoder corrects after four sweeps or more, jobs whose read had
a soft decode are left out of the timing checks, and every job has an iteration budget of 1 unless
a test gives another.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``test_host_priority_release``
     - R7. All six hard cores freed at once by a mask commit, with 30 host and 24 background jobs
       eligible; no background job completes before every host job could have left the queue
   * - ``test_host_priority_bursts``
     - R7. Host bursts into a table kept full of long background decodes, every page corrected by
       the hard decoder; no background dispatch or slot while a host job waits, and a bounded time
       from read to completion for every host job. The host-first check must judge at least 30 host
       jobs and 200 background picks
   * - ``test_background_aging_one_core``, ``test_background_aging_six_cores``
     - S2. A class 3 job against a class 2 stream, for five weight and shift settings; the class 3
       job goes exactly when its key is the largest
   * - ``test_mask_swaps``
     - class masks swapped 20 times under traffic of every class; every job completes on a core
       its mask allowed
   * - ``test_bank_swaps``
     - profiles swapped between code variants that differ in shifts, with retry-table swaps; each
       job completes ok with its admission banks; refused writes to current and referenced banks
   * - ``test_commit_cycle_binding``
     - submissions every cycle around 12 commits; binding to the old bank before the commit's
       ``pready`` cycle and to the new from it on
   * - ``test_bank_refusals``
     - exact ``REFCOUNT``, refusals outside a table and of table 7, a commit back to a referenced
       bank, schedule caches refilled after a rewrite
   * - ``test_core_drains``
     - 20 drains of busy hard cores; draining then offline, ``DRAIN`` at the change to offline, no
       dispatch to a disabled core, no job lost or duplicated
   * - ``test_core_enable_rules``
     - ``CORE_ENABLE`` refuses to leave no hard core; idle cores go offline three cycles after the
       write
   * - ``test_slot_quota_register``, ``test_slot_quota_field_bits``
     - S1. ``SLOT_QUOTA`` refuses values below 3 and above 64 and ignores bits above 6
   * - ``test_slot_quota_floor``, ``test_slot_quota_under_traffic``
     - R3. Background reads stop at the quota while host reads complete
   * - ``test_acceptance_swaps_and_drains``
     - the acceptance criterion at reduced size: 20 profile swaps and 4 drains under mixed traffic
   * - ``test_cores_freed_with_new_winners`` (module ``test_sched_boundaries``)
     - B1. Streams of host jobs of the tiny code whose held reads, all on one channel, are
       released one a cycle, each with a deadline 64 cycles earlier than the one before, so that
       their reads end in that order every second cycle. On the hard pool eight streams of 48 jobs, more than both buffers of the six cores
       take, so the cores free one at a time while the stream goes on. On the soft pool ten
       rounds in which host soft attempts with budgets of 4 to 10 that never converge fill the
       four contexts and a stream of 16 clean host soft attempts, held before them, is released
       90 cycles after the last but one iteration of the shortest, so that its context frees
       while the stream rises.
       A hard core must take no dispatch between a dispatch to it and the ``core_load_start`` of
       that dispatch, and a soft context none before it shows the job or the LLR generator hands
       the job back. A scene is a dispatch of a host job after which the election holds, in each
       of the 4 cycles from the second after it, a host job of earlier deadline that rose after it
       and is not yet dispatched. The test fails with fewer than 6 scenes on a pool, or fewer than
       2 on a core or context that held work within 64 cycles before the dispatch
   * - ``test_abort_around_election`` (module ``test_sched_boundaries``)
     - B2. Job 17 alone, its read held and released, then ``ABORT`` written after a delay that
       grows by one cycle a trial, 40 trials on each pool (a hard decode of the tiny code, then a
       soft attempt). The id is submitted again in the cycle after the completion is seen. A job
       that was dispatched must complete at the end of that step, with status ok after a hard
       decode and ok or aborted after a soft one, and never while a context holds it. A job that
       was never dispatched must complete aborted and name no decoder. The new job must complete
       as the model decides, with its own data. The test fails unless each pool reached aborts at
       every offset from 0 to 10 cycles after the rise of the job's eligibility, and trials
       aborted before eligibility, aborted while eligible and with the dispatch standing
   * - ``test_one_word_codewords`` (module ``test_sched_boundaries``)
     - fourteen host jobs of a code of 512 bits (Z = 64, 4 × 8 blocks) one at a time, each
       loading into a hard core as one word while both of its buffers are free; each must
       complete within 4,000 cycles

``KYL_LONG=1 make test SUITES=top_sched`` adds ``test_acceptance_swaps_and_drains_long`` with 200
profile swaps and 20 drains, about seven minutes.

Soft decodes and the ladder
---------------------------

The ``test_top_soft`` module of the ``top`` suite runs the soft steps of the ladder at the ports.
Every read comes from the threshold-voltage channel's stored cells, so the three sensings of a
soft attempt are of the same cells as the reads before it, and each job uses the LLR map measured
on a channel like its own. A test picks each page by running the model's decoders on it, so that
every path of the ladder is taken, and fails when a path's cover point is not reached. The soft
contexts are watched through the probes ``ctx_state``, ``ctx_job`` and ``ctx_host`` of each soft
core.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Stimulus
     - Covers
   * - ``test_soft_decodes_per_profile``
     - on the Z = 64, Z = 128 and production profiles: a failed hard decode then a one-sense
       success, a three-sense success from start step 16, an uncorrectable soft attempt, and a
       soft attempt at a budget of 2
     - soft data and metadata, correction counts, iterations, syndrome weight of an uncorrectable
       completion
   * - ``test_soft_ladder``
     - hard fail then one-sense success with no new read; step 0 failing on both decoders then a
       re-read that decodes hard or soft; every read failing then a three-sense success; every
       step failing; start steps 1, 2 (the last re-read) and 16; no retry list
     - recovery ladder with soft cores, ``final_step``, sense requests of the soft attempt
   * - ``test_soft_z_changes``
     - soft core 7 disabled; Z = 64, 128 and 256 jobs alternating on soft core 6, two of them
       resident at once
     - per-context Z and schedule caches
   * - ``test_soft_host_burst_at_limit``
     - both soft cores on production decodes that run to 30 iterations; 125 host jobs with held
       reads and a deep-retry job at the soft attempt fill the table; the reads are released
     - full table beside busy soft cores, R8: the three-slot request takes the first freed slots
       while host reads wait
   * - ``test_soft_abort``
     - aborts of a job running on a soft core, of one loading, and of a background job suspended
       beside a host job
     - abort on the soft pool
   * - ``test_soft_time_accounting``
     - lone one-sense, three-sense and re-read jobs; a background soft attempt suspended for a
       host job on the only soft core; the bounds of Time accounting with the 16-cycle cover
     - soft wait and execution totals, suspended cycles counted as wait
   * - ``test_soft_quota_gathering``
     - a quota of 4, three background jobs holding slots with held reads and a fourth failing into
       the soft attempt; 20 host jobs, then the held reads released
     - S1: host reads are granted while the quota holds the gathering request, which completes
       once background slots are freed

The tests run in about four minutes together. ``KYL_LONG=1`` lengthens the Z sequence of
``test_soft_z_changes``.

Soft pool at the ports
----------------------

The soft-pool tests of the ``top_sched`` suite watch the pool through the job table's
``soft_eligible`` vector, the context ports of both soft cores (``ctx_state``, ``ctx_job``,
``ctx_host``, ``iteration_done``, ``iteration_host``), the scheduler's soft dispatch
(``soft_dispatch_valid``, ``soft_dispatch_job``, ``soft_dispatch_core``, ``soft_dispatch_ctx``)
and the generator's return to the job table (``llr_return_valid``, ``llr_return_ready``,
``llr_return``). As in Kyllini-LDPC soft pool, section Contexts, a context counts as taken from
the cycle after its dispatch. The testbench keeps it taken until the core shows the job loaded, or
until the cycle after the generator hands the job back, and from then on follows ``ctx_state``. A
job's start bound runs from the rise of its ``soft_eligible`` bit to the cycle its context enters
running. The testbench computes the pool credit and the core credit of each soft core from the
iteration pulses as Kyllini-LDPC soft pool
defines them, as intervals where the order of an iteration and an eligibility or context change is
not known. The protectable cores, and with them P and the target t, follow the class masks of the
current scheduling table and ``CORE_ENABLE``. A pulse within four cycles of a scheduling commit
steps the core credit with the settings before and after it. From the pool credit and the runnable
background contexts of the protectable cores it follows the protected cores by the grant and keep
rules of the section Protected cores, once with each end of the pool credit's interval, and counts
a core as protected only where the two agree.

At every iteration pulse the block model predicts what the core runs from that preemption point
(section Choice at a preemption point), from the contexts three cycles before the pulse, the
protection, the pool credit and D'. A host job dispatched to a free context of the core whose load
has not begun counts there as host work, because the core suspends its background context for it
(Kyllini-LDPC soft core, section Contexts). Four cycles after the pulse the monitor compares the
prediction with the context that runs, or with a host context that the core waits for. A point is
left undecided when a context changed state around it for another reason than the switch, when the
protection changed there, or when the sign of a credit that the choice needs is not known; a decode
that ended at the point is not judged. Every test reports the judged and undecided points.

Every bound of these tests that needs the iteration length T_it takes it from the rules of
Kyllini-LDPC soft core, section Cycle counts, applied to the code's soft list: circulants issue in
list order one a cycle from the cycle after the start of the pass, a circulant waits for the
write-back of its column by an earlier layer, the last circulant of a layer waits for the close of
the layer before, and the next pass starts d + 10 cycles after the last issue. These rules give the
iterations of that section's table (659, 663 and 657 cycles) and 117 cycles on the Z = 128 code of
the short forms. The lengths measured between iteration pulses are printed only.

In every soft-pool test a monitor fails the test when:

* a job is held by two contexts, or is soft-eligible for more than three cycles while a context
  holds it or its dispatch is outstanding;
* a dispatched job shows loaded in another context than the one its dispatch named;
* a suspended job loads into any other context;
* a core holds two background contexts;
* a job is dispatched to a soft core that was disabled or draining (``core_enabled`` low or
  ``core_draining`` high) in every cycle from 4 cycles before the dispatch;
* a host job is placed on a core with a context taken while the other core, allowed host work by
  its mask, has none taken in the cycle of the dispatch and the two before it (S3). The same
  placement also fails when the other core has none taken from the fall of the job's
  ``soft_eligible`` bit to its load, where only dispatches made before the job's own count. The
  other core counts only when it was enabled and not draining in every cycle from 4 cycles before
  the start of that span to its end, because a disabled or draining core takes no job;
* a background job is placed while the credit is not positive and a host job stays eligible from
  16 cycles before to 64 cycles after that placement, unless the job's key, counted from the rise
  of its ``soft_eligible`` bit less 16 cycles, may have reached the age limit;
* more cores than the share protects, or one core while the credit is not positive, keep a
  background job running beside a loaded host job for longer than an iteration, a host fill and 64
  cycles;
* a core runs something other than the model's choice at a judged preemption point;
* a core runs nothing beside a loaded or suspended host context for longer than a host fill and
  64 cycles (P3);
* the LLR generator hands back a background job that was dispatched with its mark set, with no
  cancel request for its context since the dispatch. The marks are followed as Kyllini-LDPC LLR
  generator, section Cancels and returns, defines them: a hand-back without a cancel request sets
  the mark, because a host launch cancels only a streaming load, one with a request sets it where
  the core showed the load, and a context that leaves loading with the job clears it.

Expected completions come from the block model with the soft steps of the ladder and the
fixed-point soft decoder. Background pages are read at an error rate of 0.2 on every sensing, so
every background decode runs its whole budget, which the test checks in the model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Covers
   * - ``test_escalated_host_start``
     - R1, R11, R12, R13, S3, S6. Production profile. Ten background soft attempts with a budget
       of 30 are live at all times, so both soft cores run background work and more of it waits.
       Escalated host jobs, one at a time, are read from a held packet released at a chosen phase:
       random, a positive credit with a protected context (share 255 and 128), the LLR generator
       loading a background job, a background job in its last iteration, cold schedule caches just
       after a commit of the host's profile, and two cold host jobs at once with the credit not
       positive. The share is swapped between 64, 128, 192 and 255 by scheduling-table commits
       under the background traffic, and the test fails unless each share has a start and the
       swaps cross 128 upward and downward. A host job is released only once the start bound's
       condition on host demand holds (section Start bound): a core with a free context and no host
       work, where either the pool credit cannot be positive, so no core is protected, or the
       core credit is at or below −t, so that D' is at or below 0 after a pass of either kind at
       the trial's share. An idle core alone is not enough while the credit can be positive,
       because a background job takes it first and the core keeps its credit. When
       the core credits hold the condition off for more than four iterations, the share is
       lowered to 64 until it holds and then set back, because at a share of 255 a core needs 256
       background iterations after a host iteration. Every start must come within 1,000 cycles of eligibility. The test fails when a
       phase is not reached, and prints the worst figure for each share. The host profile is the
       production code with a sweep limit of 1, so that its hard decode fails after one sweep;
       its soft list and N are those of the production profile, and its pages are chosen so that the
       model's soft decode with a budget of 1 succeeds; with the host budget of 4 they take two
       soft iterations. A host job that waits past an iteration and a fill while the other
       core has a free context fails the test, because it was placed beside the protected context
       (S3)
   * - ``test_placement_monitor`` (module ``test_soft_monitor``)
     - S3 check of the monitor, fed scenes without the design. A host job is dispatched beside
       running background work while a background job dispatched to the other core earlier has
       its load cancelled by the host launch before that core shows it. The check must pass this
       placement and note it. The same placement must fail once, at the dispatch, when the other
       core is idle, and also when the background job is dispatched to it only after the host
       job. A placement on the idle core must pass, and a reservation that is never handed back
       must stay. A background job whose load ended cancelled without a cancel request, shown at
       the core or not, and whose next load is also handed back without one, must fail the check
       of kept loads once. A second hand-back after a cancel request, or after a finished load,
       must pass
   * - ``test_soft_share``, ``test_soft_share_0``, ``_32``, ``_64``, ``_129``, ``_160``,
       ``_192``, ``_240``, ``_255`` (modules ``test_soft_share`` and ``test_soft_share_range``)
     - S2, R1, delivered share. Eight host and six background soft attempts with a budget of 30
       that never converge are live, so a host and a background job are soft-eligible in every
       cycle, and the default scheduling table with only the share changed. After a warm-up the
       delivered share b / N of the section Delivered share is measured over a window of N
       iterations of both cores. The short form runs the Z = 128 code with 128 iterations of
       warm-up and N = 512. The tolerance is the bound of that section,
       g · (N / 30 + 4) + N / 120 + 5 + N / 1,024 over N, with g = 1 + floor((E + T_llr) / T_it)
       from E = 240, T_llr a soft-attempt load behind the rest of a kept one (65 cycles on the
       Z = 128 code, 471 on the production profile) and T_it the iteration that
       the rules of Kyllini-LDPC soft core, section Cycle counts, give for the profile's soft
       list (117 cycles on the Z = 128 code, 659 on the production profile). On the Z = 128 code
       that is g = 3 and 0.143. With
       ``KYL_LONG=1`` each runs the section's measurement, the production profile with 512 and
       N = 2,048, where g = 2 and the tolerance is 0.082, above the 0.05 that the section asks of
       b / N. The soft pool document's T_llr of 707 gives the same g. The long form has not been
       run with g = 2. The
       test fails when the steady load is broken in any cycle of the window, and when fewer than 20
       preemption points of a protected core with both kinds of work are judged (share above 0).
       Every background wait that begins after the share takes effect and ends by the window's
       end is held to the smaller of the bounds of the section Background wait that apply: the
       credit bound A for a credit window of at least B · s / 128 iterations (shares up to 68 with
       W = 16) when a host job was soft-eligible in every cycle of the wait, and the age bound
       A_L at every share. A wait still open at the window's end is judged only once it is past
       its bound, and the log gives the waits judged and those left open. At shares of 128 and
       above only A_L applies, which is over 262,144 cycles and longer than either form of the
       test, so there it cannot fail. The jobs still live after the window are aborted, and their
       completions are checked as any abort
   * - ``test_soft_share_quick_192``, ``_240``, ``_255``
     - P1. As above, with host jobs that converge in their first iteration on both cores, so every
       host iteration is the first of its context; the delivered share must be within the same
       tolerance
   * - ``test_soft_share_160_core1_host``, ``test_soft_share_192_core0_host``,
       ``test_soft_share_255_core1_host`` (module ``test_soft_share_masks``)
     - Q = 1. As the share tests, with one soft core kept to host work by its class mask, so one
       core is protectable and its target is min(2 · s, 255). The delivered share must be within
       the Q = 1 bound of the section Delivered share of e = min(2 · s, 255) / 512, which is
       0.498 at all three shares. No background job dispatched more than 8 cycles after the commit
       may load into the host-only core
   * - ``test_soft_share_mask_swaps`` (module ``test_soft_share_swaps``)
     - Q = 2 to 1 and back at a share of 192, by scheduling-table commits under the traffic of the
       share tests: both cores allow every class, then soft core 0 host work only, then both
       again. As in the Q = 1 tests, no background job dispatched after the commit of the second
       phase may load into soft core 0. Each phase counts its warm-up from its commit and measures
       its own window, which
       must deliver e of its Q (0.750, 0.498, 0.750) within the tolerance, with at least 20
       judged preemption points of a protected core, and every preemption point of the run must
       go as the model chooses. The swap keeps core 0's background job in its context, which
       then yields to host work beside it
   * - ``test_soft_share_drains``
     - Drains under share traffic. The traffic of the share tests at a share of 192, with soft
       core 0 drained to offline and brought back, soft core 1 drained with the drain cancelled
       after 400 cycles, then the same with the cores swapped, 120 iterations of both cores
       between two changes of ``CORE_ENABLE``. The monitor holds every placement to the enable and
       drain state of both cores, and the preemption points to the protection that follows them.
       The test fails unless a host placement was made while the other core was disabled or
       draining, a host placement was judged against an idle core, a job went back to the table
       from a drained core and a preemption point of a protected core with both kinds of work was
       judged
   * - ``test_host_beside_protected_128``, ``test_host_beside_protected_120``
     - P2. Z = 128 code, window 8. Soft core 1 takes host work only and is kept busy by two host
       jobs with a budget of 6, while soft core 0 is closed and four background jobs wait, until
       the credit reaches its ceiling; soft core 0 is then opened and its background job is
       protected. Host jobs with a budget of 3 and the earliest deadline are submitted while soft
       core 1 holds host work in both contexts and soft core 0 has a context free beside its
       protected background job, so they are placed beside the protected context. At a share of
       120 soft core 0 yields to host work after 16 background iterations, so that a filler can
       take its free context at rank 1 of the placement. There a third filler keeps soft core 1
       full, and a filler that ends beside the protected context is replaced only once the next
       target is placed. Each must end within H of the section Host progress on a protected core
       for four passes, with T_it = 117 cycles from the cycle-count rules; every second one is
       aborted
       while it is loaded or suspended beside the protected context and must complete within an
       iteration, the election latency and 200 cycles. Each binds to a bank of its own profile,
       which is committed away after its admission; once the job has completed that bank must
       take a rewrite. The test fails unless two jobs complete and two are aborted in the scene,
       and unless the protected core alternates
   * - ``test_host_beside_cancelled_load``
     - P3. Production profile, share 255, window 2, soft core 1 closed. A host job fills the
       credit while a background job waits, the data of a second host job are released and the
       background job is let onto soft core 0 after an offset, so that the host launch cancels its
       load with the credit positive. The offset is moved until that happens. The host job must
       start within 1,000 cycles, and the idle check of the monitor must not fire
   * - ``test_background_wait_from_lower_limit``, ``test_background_wait_default_table``
     - S2. Two background jobs alone take the credit to its lower limit, then ten host soft
       attempts with a budget of 6 keep both cores busy and more host work waiting. A background
       job with a budget of 30 then becomes eligible with the credit at −256 · W and no
       background job in a context. It must not be dispatched before floor(256 · W / s) + 1 host
       iterations have completed after its rise, and must be dispatched within A for a = r = 0.
       The test fails when the credit is not at its lower limit at the rise, a background
       context is held then, or no host job is soft-eligible in some cycle of the wait. Small
       Z = 128 code with T_it = 117 cycles from the cycle-count rules, at a share of 1 with a
       window of 1
       (257 host iterations) and at the default share of 64 with a window of 16 (65 host
       iterations)
   * - ``test_background_wait_age_limit``
     - S2, age limit. As above at a share of 0, where the credit never turns positive, with a
       class 3 weight of 248 at an aging shift of 10, so the job's key reaches the age limit after
       8,192 cycles of eligibility. The job must not be dispatched before 8,192 − 16 cycles after
       its rise, and must be dispatched within A_L with the limit less the weight term in place of
       L. No core holds a background context, so no host job may be dispatched from 8 cycles after
       the key reaches the limit until the job is
   * - ``test_suspended_job_and_mask_swap``
     - R5. A background job suspended beside a host job, three times; a mask commit that allows
       only host work on both soft cores while it is suspended; it resumes in its own context, no
       background job is placed while the masks forbid it, and every job completes as the model
       decides
   * - ``test_host_load_cancels_background_load``
     - R11. Production profile; the host's data is released at offsets into a background load
       until the load is cancelled; the background job goes back, loads again and completes as the
       model decides. A host soft attempt of the tiny code is released once that second load
       streams, which is kept: the background job must be handed back only once, the host load must
       end after the kept load, and the host job must start within 1,000 cycles
   * - ``test_background_beside_short_host_stream``, ``..._split_masks`` (module
       ``test_soft_starvation``)
     - S2 under short host decodes. Fourteen host soft attempts of a 512-bit code (Z = 64, budget
       1 to 3, converging in one or two iterations) stay live, each completion followed by a new
       one. After 3,000 cycles a background soft attempt (class 1 to 3, budget 12) of the
       production profile, which converges in its first iteration, is submitted. Share 64, window
       16, classes 1 to 3 at weight 255 and aging shift 11, read latencies of 2 to 12 cycles and
       every port ready; the second case gives soft core 6 host work only and soft core 7
       background work only. The job must be handed back at most once and complete while the host
       stream goes on: each wait within A_L = 13,067 cycles (a = r = 0, B = 3, T_it = 659,
       T_llr = 471), the cancelled load within E + 4 · T_llr = 2,124 cycles of its dispatch, the
       kept load to the completion within E + T_r for one pass and the output, 14,035 cycles, and
       42,533 cycles in all from its first eligibility, with 240 cycles allowed for the job table
       to take the return. These bounds take T_llr = 471, a soft-attempt load behind the rest of a
       kept one, where Kyllini-LDPC soft pool, section Background wait, gives the production
       profile T_llr = 707 and T_it = 760, so the test's bounds are the tighter ones. Covers K5
   * - ``test_host_beside_kept_load`` (module ``test_soft_kept_loads``)
     - K1. Production profile, soft core 1 allowed class 3 only and holding such a job
       throughout. A background soft attempt whose first load on soft core 0 was cancelled for a
       host launch is placed there again, and an escalated host soft attempt launched early, in
       the middle or late in the kept load (by thirds of the load, at least one trial each) is
       placed beside it. The host job must start within 1,000 cycles and within B = E + max(T_it,
       T_llr, T_ahead + T_fill), with its own E from eligibility to launch, T_it = 659 from the
       cycle-count rules and T_llr and T_ahead behind the rest of the kept load, and no background
       iteration may start before it. The background job must be handed back once and complete as
       the model decides
   * - ``test_host_beside_kept_load_waiting_for_fill`` (module ``test_soft_kept_loads``)
     - K2, K6. Both profiles committed, so every cache is cold, and twelve hard jobs alternating
       between two codes keep the fill bus busy while a background soft attempt opens its load
       on soft core 0, so its fill waits. A host launch for soft core 1 cancels that load, and the
       job is placed in the same context again. An escalated host soft attempt launched 20, 300 or
       700 cycles after the end of the first host load must have its first column within 16
       cycles of its launch, and must start within 1,000 cycles and within B with a put-back and
       one host load ahead. A trial counts when the kept load waits for column 0 or when the
       freed context dropped its fill request, and in the latter the kept load's first column
       must come within 16 cycles of the end of the loads ahead of it
   * - ``test_host_fill_beside_waiting_background_fill`` (module ``test_soft_fill_order``)
     - K6. The production code at profile 0 and two codes of its size with no user or metadata
       bytes at profiles 1 and 2, all rewritten and committed, so every cache is cold; soft core
       7 allows the background classes only and runs a 30-iteration job throughout. Twelve hard
       reads alternating between profiles 1 and 2 are released at once, a background soft
       attempt's sensings 0 or 150 cycles later, and an escalated host soft attempt's about 200
       or 30 cycles before, or 120 cycles after, the end of the background read, two trials each.
       A trial counts only when a background fill request of soft core 6 waits at the host
       launch and the host job is placed beside the background job; every pair of release times
       and both the cancelled and the finished background load must be met. The host job must
       request its fill within 8 cycles of its first column and start within 1,000 cycles and
       within B = E + max(T_it, T_llr, T_ahead + T_fill) with T_it = 659
   * - ``test_host_in_context_freed_with_waiting_fill`` (module ``test_soft_fill_order``)
     - K7. The same cold caches and hard reads. A background soft attempt streams into soft core
       6 context 0 while its fill request waits, a host launch for soft core 7 cancels it, and a
       second host job is placed on soft core 6 in the freed context while the background job
       is kept out by the class masks; eight trials over two commit times and two release times.
       A trial counts only when the dropped request would still wait, by a model of the store's
       rotation, when the host load's column 0 is due. The request must drop within 4 cycles of
       the free, the host load's column 0 must come within 4 cycles of being due, its fill must
       be requested within 8 cycles of that column, and the host job must start within 1,000
       cycles and within B
   * - ``test_gathering_held_by_quota``
     - S1. Quota of 4, three background jobs holding slots and a fourth at the soft attempt; the
       gathering request stops at one slot while twelve host jobs get slots and complete, then
       gathers sense indices 1 and 2 once the held jobs end
   * - ``test_gathering_under_host_reads``
     - R8. Host reads keep every slot in use; a deep-retry job and then a host job at the soft
       attempt each gather three slots within 6,000 cycles, and host reads are granted after each

``KYL_LONG=1 make test SUITES=top_sched TEST_MODULES=test_soft_start`` runs
``test_escalated_host_start`` with at least 54 trials, a trial of two host jobs counting two starts,
and each phase and each share reached at least three times. With ``KYL_LONG=1`` the share tests
run the long form above, and ``test_background_wait_production_default_table``,
``test_background_wait_production_share_1`` and ``test_background_wait_production_share_192``
repeat the background wait on the production profile with T_it = 659 cycles from the cycle-count
rules, where A is 36,129, 122,849 and 16,256 cycles. At a share of 192 the credit is taken to its lower limit by four background
jobs of 18 iterations, because one pair within the largest budget of 30 cannot do it.

In the short form each share test runs about 40,000 cycles, ``test_soft_share_mask_swaps`` about
116,000 and ``test_background_wait_age_limit`` about 10,600. The long form of
``test_soft_share_mask_swaps`` measures three windows of the production profile, about three
times the cycles of one long share test.

Drains, swaps and resets with the soft pool
-------------------------------------------

The ``top_drain`` suite runs on the scheduling testbench with the soft steps of the ladder in the
model, and adds the probes that the soft-pool connections name: ``soft_eligible`` and the context
state, job and class of both soft cores, with their ``iteration_done``. The probes say where a job
is, never what it decodes, and every test checks on every cycle:

* no job is held by two contexts, or held by one while it is soft-eligible;
* a soft core holds at most one background context and runs at most one;
* a draining soft core starts no background context after 12 cycles and begins no load after 600,
  an offline one takes no work, and a host job that a draining core holds becomes soft-eligible
  again only after a new read of a later step;
* every host job starts within B of becoming soft-eligible, whenever the host jobs then
  waiting do not outnumber the enabled soft cores that are not draining and hold no host work,
  less those of them that can be at rank 3 of the soft-pool placement. B is taken from the
  section Start bound of the soft-pool document with E = 240, T_it the pass bound of the
  soft-core document for the longest soft list admitted so far, and T_llr and T_fill of the host
  job's own profile, and never above 1,000 cycles. On the small codes of the suite B is 509
  cycles (tiny) to 517 (Z = 128).

``CORE_STATUS`` and ``IRQ_STATUS.DRAIN`` are predicted by the model from the ``CORE_ENABLE`` writes
and the work the probes show on each core. A draining core reads online and draining while it holds
work and must read offline, with ``DRAIN`` set, 600 cycles after its last work left (a soft core)
or 2,000 cycles after the drain began (a hard core). In between either reading is accepted, and
two cycles of slack cover the register path.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Stimulus and checks
   * - ``test_drain_idle_soft_core``
     - an idle soft core goes offline three cycles after the write, with ``DRAIN``
   * - ``test_drain_loading_host``, ``test_drain_loaded_host_beside_background``
     - S5. A host job loading, or loaded beside a running background job, when its soft core
       drains; it finishes on that core. The loaded host job's read is held and released so that
       it becomes eligible just after a preemption point, and the drain is written with at least
       24 cycles of the background iteration left
   * - ``test_drain_loading_background``, ``test_drain_suspended_background``
     - a background job loading, or suspended under a running host job, when its core drains;
       it restarts and completes once on the other soft core
   * - ``test_drain_during_count_pass``
     - a drain during the count pass after the last iteration of a background job
   * - ``test_drain_cancelled``
     - the enable bit set again while a soft core drains; online at once, the job completes once
   * - ``test_drain_both_soft_cores``
     - both soft cores drained while each holds a host job beside its background job and further
       host soft work waits with no free context; no load while both drain, no background job
       completes, the host jobs complete after the cores return
   * - ``test_swap_while_preempted``
     - a profile bank committed while a background job is suspended; it completes with its old
       bank, later jobs bind to the new one, ``REFCOUNT`` of the old bank reaches zero only when
       the job completes
   * - ``test_abort_waiting_for_reread``, ``test_abort_while_gathering``, ``test_abort_suspended``
     - aborts while a re-read is outstanding, while the soft attempt gathers its three slots, and
       while the job is suspended on a soft core; packets for the job afterwards are dropped
   * - ``test_abort_gathering_with_sensings_open``, ``test_abort_gathering_without_slots``
     - aborts of a gathering soft attempt whose two requested packets are held, and of one that
       the quota keeps at no slot; the job completes aborted once its packets end, or at once, and
       asks for no further sensing
   * - ``test_reset_with_soft_pool_busy``
     - reset with both soft cores decoding, an LLR load in flight and a gathering request; the
       pool comes out empty and packets of the old epoch are dropped
   * - ``test_first_cycle_after_reset``
     - a submission, an APB write, a stream beat and every ready input high in the first cycle
       after reset
   * - ``test_drain_in_dispatch_cycle``, ``test_drain_at_end_of_load``,
       ``test_host_load_cancels_background_load``, ``test_preempted_job_stays_on_its_core``,
       ``test_commit_back_during_soft_decode``
     - races that the protocol models cover, one per counterexample (Soft pool protocol,
       Top-level tests)
   * - ``test_acceptance_drains_and_swaps``
     - the acceptance criterion at reduced size: 20 profile swaps with LLR-map, retry and
       scheduling swaps, and 4 drains of hard and soft cores, under mixed traffic of the four
       classes with soft decodes, preemption and re-reads. Only drains that reach offline are
       counted, and one drain in five is cancelled on top of them. The test fails when no hard or
       no soft core was drained, and when no soft decode of the run would have ended otherwise
       with the LLR bank committed while its job was live. Part of the traffic is tracked, and
       the completion port takes every record at once so that the tracking checks know when each
       sample entered the completion queue
   * - ``test_acceptance_completion_backpressure``
     - the same run with the same seed and the completion port ready in nine cycles of ten, so
       that records wait in the completion queue during swaps and drains. The tracking counts,
       each group's shifts and the level updates are checked exactly, as described under
       Tracking on drifted channels

``KYL_LONG=1 make test SUITES=top_drain`` adds ``test_acceptance_drains_and_swaps_long`` with 200
profile swaps and 20 drains. The short form takes about 65,000 to 100,000 cycles and three to five
minutes, the long form about 520,000 to 585,000 cycles and 18 to 38 minutes.

The suite reads the start bound as applying to a host job that can be placed beside a background
context or on an idle core. A host job that becomes eligible while as many host jobs as free soft
cores are already waiting or decoding waits for a whole host decode, which no placement rule
shortens, and is counted but not held to the bound. A waiting host job is also released from the
bound when a drain, a scheduling commit, the credit turning positive or a later host job with an
earlier deadline leaves fewer free soft cores than the waiting host jobs that can be placed ahead of
it, itself included. A host job held to the bound fails the test B cycles after its eligibility
when it has not started by then, so a job that never starts is caught as well. The testbench keeps
an upper bound of the credit from the ``iteration_done`` and ``iteration_host`` pulses, taking each
change at the pulse and adding the share for every host iteration with a background job
soft-eligible in the three cycles before it. It keeps an upper bound of each core credit D_k in the
same way, adding t for a host iteration while the core holds a background context in the cycle of
the pulse or the one before, and taking the larger step when a scheduling commit or a
``CORE_ENABLE`` write came within 12 cycles before the pulse. A core can be at rank 3 while the
credit can be positive, the core is protectable and its D_k bound plus t is above 0, which
covers D' after a pass of either kind. A core without a background job counts as well, because a
background job takes it first and the core keeps its credit. At most P cores are counted. A host
job that has left ``soft_eligible`` but is not yet shown by a context counts as host work on one
core. The acceptance run draws the soft cores' class masks at each scheduling swap, both cores
allowing every class in half of the swaps and one of them host work only in the rest, so that P and
t of a share of 192 change under traffic.

An abort that meets a soft attempt gathering its slots completes the job once every sensing it
requested has ended, at once when none was.

Read-level tracking at the ports
--------------------------------

The tracking model steps once a cycle beside the testbench. It takes each sample at the cycle e
in which its record entered the completion queue, checks it in cycle e + 1, adds it at the end of
cycle e + 4, and applies firmware ``TRACK_SHIFT`` writes at the end of the cycle in which they
complete, all as the interface document gives them. The entry cycle is known only when the
completion port takes every record in the cycle it is offered and the ring is off, because a
record that enters an empty queue is offered from cycle e + 1. The ``top_track`` suite runs on
such a testbench, with every other port always ready, and a sample whose entry cycle is not known
fails the test. ``test_samples_under_completion_backpressure`` is the one exception, described
below. A register write that lands where the interface document leaves the order free against a
sample fails the test as a testbench fault.

The model binds each submission to the shift its group holds in the cycle of the transfer, and
every sense request must carry it. The sequencer model senses a transfer-only first read at the
shift that the level-update port last delivered for the job's group, and every other read at the
request's ``level_shift``. Those delivered shifts outlive a reset of the block.

The level-update monitor checks each offer in the cycle it first appears. It must carry the first
dirty group after the last offered one, with the shift that group held in the cycle before, and
must stay unchanged until ``lvl_ready`` takes it. When a group is dirty in a cycle in which the
port holds no offer or its offer is taken, an offer must appear in the next cycle. This holds from
the first cycle after reset, in which all 256 groups are dirty. At the end of a test every dirty
group must have been sent.

A read of ``TRACK_SHIFT`` must show the shift that the group held in the setup cycle of the
access, the cycle with ``apb_psel`` high and ``apb_penable`` low. Reads of ``TRACK_ACC`` and
``TRACK_COUNT`` are judged five cycles after they complete, against the values the group held in
any cycle from the read's completion to four cycles later. The tracking counters must show every
event older than two cycles and no event of the read's own cycle, and a read takes off the events
it showed. ``IRQ_STATUS.TRACK`` follows the same rule: a read that completes in the cycle after
an engine change may show the bit either way, and one that completes two cycles after it must
show it. These per-cycle checks are made in every ``top_track`` test.

First reads are stored with chosen errors, 0-to-1 and 1-to-0 separately, which the hard decoder
model corrects in full, so each sample's correction counts are known before it is submitted.
Records of jobs that write data enter the queue at most every second cycle, because the write
master takes the responses of one step at a time. A burst that enters in consecutive cycles is
therefore led by one job whose write response is held, followed by jobs of the same code without
user data or metadata (profile 1). Their steps make no write and complete one a cycle behind the
lead once its response is released. Their codeword is all zeros, so they carry 1-to-0 corrections
only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``test_burst_window_one``
     - T1. Window 1, bursts of six samples of one group at the group's shift, up and down: one
       sample is added and five are stale, so the shift moves one step per burst. A burst sensed
       at an older shift is stale throughout. At least ten pairs of samples enter in consecutive
       cycles
   * - ``test_burst_larger_window``
     - T1 at window 4: bursts of ten add four samples, decide once and leave six stale. Two more
       samples leave the group part-filled, and at window 3 a burst of six then decides twice
       without a move, every sample added
   * - ``test_firmware_write_around_decision``
     - T1. A window-1 sample that moves the shift, and a ``TRACK_SHIFT`` write that completes in
       each cycle from three before to six after the sample's entry, with the value the group
       holds and with another. The write is timed from the measured delays of the release and of
       an APB write, and each of the 20 offsets must be reached. The model's outcome must match
       the rules of the interface document for each offset, and every shift, count and level
       update must match the model
   * - ``test_shift_read_around_engine_change``
     - window 1, a sample that moves the shift, and one ``TRACK_SHIFT`` read per trial with its
       setup cycle from 2 cycles before the change to 2 after it, timed from the release as in the
       test above. Each of the 5 offsets must be reached. The read must show the old shift up to
       the cycle of the change and the new one after it
   * - ``test_irq_and_count_after_engine_change``
     - the same trials with reads of ``IRQ_STATUS`` and ``CNT_SHIFT_CHANGES`` that complete 0 to
       3 cycles after the change. Each of the 8 offsets must be reached. ``TRACK`` and the count
       must show from 2 cycles after the change
   * - ``test_setting_written_four_cycles_ahead``
     - writes of ``TRACK_WINDOW`` (16 to 1) and of ``TRACK_CTRL.ENABLE`` (both ways) that complete
       4, 5 or 6 cycles before a sample's entry apply to it, and writes 5 or 6 cycles after its
       entry do not, timed as in the test above
   * - ``test_window_read_during_burst``
     - reads of ``TRACK_ACC`` and ``TRACK_COUNT`` started in each of 24 cycles from the release
       of a burst of eight samples of the group: each shows the group with or without the
       samples in flight, and completes within 4 cycles of the first cycle of its access phase
       or later in which no sample is checked. Some reads must meet a checked sample in every
       cycle of their access
   * - ``test_window_read_at_window_end``
     - the reads of the test above under window 8, so that the eighth sample of each burst ends
       the window. The model must decide each burst at that sample, and each read must show the
       group before the burst, within it, or restarted after the decision
   * - ``test_first_sample_after_reset``
     - T2. From the random start state, and after a reset in which seven groups held counts short
       of their window, groups without samples read zero and the first sample of a group reads
       back as exactly its own counts
   * - ``test_reset_with_shifts_in_traffic``
     - T3. A reset of one cycle while groups hold shifts from -100 to 12, jobs run, level
       updates wait behind a held ``lvl_ready`` (random after the reset) and a sample that would
       move group 50 is in the engine's pipeline; group 50 then reads zero. A ``TRACK_SHIFT``
       write and a submission land in the first cycle after release. Groups 0 to 255 are then
       sent in order with shift 0, group 0 again with the written shift unless its first offer
       was chosen after the write, and samples at shift 0 move the groups that held other shifts
       before the reset
   * - ``test_admission_at_engine_change``
     - Submissions of one group in each cycle from e + 2 to e + 7 around a decision of a sample
       that entered in cycle e: those admitted up to e + 4 bind the old shift and later ones the
       new one, on every sense request, and the samples sensed at the old shift are stale
   * - ``test_admission_at_firmware_write``
     - Submissions of one group in eight consecutive cycles around a ``TRACK_SHIFT`` write,
       three times, also with a write of the value the group holds: the job admitted in the cycle
       in which the write completes binds the old shift, the next one the new
   * - ``test_bound_shift_on_every_request``
     - Jobs through three re-reads, through a re-read, the soft attempt and an uncorrectable end,
       from the soft attempt, with ``track_en`` clear, and in groups at -128 and 127. Every packet
       is held and the group's shift is written before its release. Every sense request carries
       the shift that its job bound
   * - ``test_port_held_not_ready``
     - ``lvl_ready`` held low for 4,000 cycles while 32 samples move eight groups and firmware
       writes 30 more, some twice, and the group on offer again. No transfer happens, the dirty
       groups are those changed, and on release the waiting offer goes first, then each dirty
       group once with its last shift and the group that changed on offer a second time. The same
       traffic after a reset with the port always ready must give every completion in the same
       cycle
   * - ``test_port_random_ready``
     - ``lvl_ready`` high with probability 0.15 under samples of six groups and random firmware
       writes; changes must be merged while they wait
   * - ``test_clamp_at_limits``
     - window 1, steps of 2 and 15 against limits -2 and 3, -128 and 127, and 4 and 4. A decision
       at a limit changes nothing and sends nothing, and a shift that firmware set beyond a limit
       moves only back towards the range. ``IRQ_STATUS.TRACK`` and ``irq`` follow engine changes,
       and neither a firmware write nor a decision at a limit raises them
   * - ``test_floor_fraction_polarity``
     - 18 single samples at both sides of the floor (also 0 and 65,535) and of the fraction (also
       0 and 16), and with the polarity set; each move is also worked out by hand in the test
   * - ``test_window_of_255``
     - 254 samples read back as the sums of their counts with no decision, and the 255th moves
       the shift
   * - ``test_register_refusals``
     - refused and accepted values of every tracking register, with bits outside the field set,
       and writes to the window's read-only registers and the tracking counters
   * - ``test_interleaved_bursts``
     - 30 bursts (300 with ``KYL_LONG=1``) of four to nine records in consecutive cycles from four
       groups interleaved at random, sensed at the current, an old or a random shift. A
       ``TRACK_SHIFT`` write of one of the groups, or reads of its ``TRACK_ACC`` and
       ``TRACK_COUNT``, start from four cycles before to fifteen after the release. New settings
       come every five bursts, and ``lvl_ready`` is high half the time
   * - ``test_completions_that_are_not_samples``
     - window 1: an ok completion at a re-read and at the soft attempt, a rejected, uncorrectable,
       aborted, read-error and DMA-error completion, one with ``track_en`` clear, and two with
       ``ENABLE`` clear, one of them sensed at another shift. None changes a count, a counter or a
       shift, or sends an update; a sample afterwards moves the shift
   * - ``test_soft_decode_of_first_read``
     - two first reads that the hard decoder fails and the one-sense soft decode corrects: they
       complete at step 0 with the soft decoder and are added with their own counts
   * - ``test_accumulator_saturation``
     - window 255, group 40, and with ``KYL_LONG=1`` group 41 after it. First reads of the
       ``wide`` code carry 450 errors of one kind (0-to-1 for group 40, 1-to-0 for group 41),
       which the hard decoder fails and the one-sense soft decode corrects at step 0.
       ``TRACK_ACC`` and ``TRACK_COUNT`` are read after 48, 96, 144, 145, 146 and 154 such
       samples. The accumulator passes 65,535 at the 146th and must then read exactly 65,535.
       Samples of the ``tiny`` code with 6 and 2 corrections fill the window to 254, and the
       255th sample moves group 40 up and group 41 down, after which the group reads zero
   * - ``test_window_lowered_below_count``
     - three groups at count 10 under a window of 16, then ``TRACK_WINDOW`` written to 4 at least
       8 cycles before the next entry. The next sample of each group decides: up, down, and no
       move with the values cleared
   * - ``test_samples_under_completion_backpressure``
     - six rounds of 24 jobs in groups 70 to 73, window 4 and fraction 16, with ``cpl_ready``
       high in 30 % of the cycles, the ring on with 8 entries and stalls on the other ports. 20 %
       of the jobs are sensed at the group's shift before the last write, 10 % at a random shift,
       and 10 % have ``track_en`` clear. Between rounds, with no job live, firmware writes
       ``TRACK_SHIFT`` of two groups, a quarter of them with the value held. Each round must give
       exactly the samples, stale samples, counts, accumulators and shifts that the rules give in
       record order, the window reads, counters and level updates must match the model, and some
       records must have waited at the port

An accumulator saturates only when a window's samples carry at least 257 corrections each on
average, so the saturation test uses a code of rate one half (Z = 256, 20 block rows, 40 block
columns, column weight 3, 600 user and 16 metadata bytes, profile generator seed 5) whose one-sense
soft decode corrects such reads in the model. The heavy samples hold a soft core for the whole
decode, so of 24 reads with the same 450 errors the test stores the one that the soft decoder model
corrects in the fewest iterations (5 for group 40, against 7 for the first read found). The reads,
counts and checks are the same for any such read, and the long form runs both groups as before. With
seed 1 the CI form took 70,500 cycles, against 96,300 with the first read found, and its reads and
cover point were the same. The long form with this choice of read passed on commit ``f92f18d``
(``KYL_LONG=1 make test SUITES=top_track TEST_MODULES=test_track_saturation``, seed 1) in
139,683 cycles. Both accumulators read exactly 65,535 from the 146th sample, and group 40 moved
its shift up and group 41 down. A group whose count already lies above a lowered
``TRACK_WINDOW`` decides at its next sample, because the count then passes the window.

In ``test_samples_under_completion_backpressure`` the entry cycle of a record is not known, and
the tracking model takes each sample from the cycle before its record is first seen at the port or
in the ring. A fraction of 16 never moves a shift, and firmware writes shifts only with the queue
empty and no sample in flight. No shift change or register write then lies within four cycles of
any entry, so the cycle of the entry decides nothing, and every check of the suite holds to the
cycle.

Tracking on drifted channels
----------------------------

The ``test_track_convergence`` and ``test_track_throughput`` modules of the ``top_track`` suite
run production codewords through groups whose word lines drifted, with the engine on. Each first
read is sensed by the channel described under Testbench. A tracked submission carries its group,
``track_en`` and, as ``read_shift``, the shift that the level-update port last delivered for the
group, and the testbench keeps the shift at which each transfer-only read was actually sensed.
The tracking model judges every sample, level update, window read and counter as in the directed
tests above, so the completion port takes every record at once. The figures that these tests
check come from the channel model alone.

A group has reached its best shift when the level-update port delivers it. From then on every
shift delivered for the group, and ``TRACK_SHIFT`` at the end of the test, must lie within one
step of it. Before that, a delivered shift more than one step farther from the best shift than
the group's first shift fails the group at once, so a sign error that the model shares with the
design (the model follows ``POLARITY``) ends the test within a few windows. The mean of the correction counts (``corr_0to1`` plus ``corr_1to0``) of the first
reads decoded at step 0 is compared, for every shift at which a group had at least four of them,
with the channel's expectation m at that shift. For n reads the mean must lie within
4.5 · sqrt(m / n) + 0.5 corrections of m, since the corrections of one read are close to a
Poisson count. The mean at the best shift, over the reads submitted after the group reached it,
is the figure to which the corrections must fall. Its ratio to the mean at shift 0 may exceed the
channel's ratio by at most 4.5 times the spread of the two means (the root of the sum of 1 / (m n)
over both), and the test reports both ratios.

With a window of 4 and a fraction of 3, a group at its best shift moves at a decision with a
probability of about 1 % either way, and a group one step off returns with about 99.4 % (Poisson
counts at the rates of the channel), so a second step away is not expected in any run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``test_track_convergence``
     - groups 3, 77, 140 and 255 drifted by -3, -1, +2 and +3 level steps, three reads of each in
       flight, window 4, fraction 3, floor 8, step 1, limits -16 and 16, ``POLARITY`` clear,
       ``lvl_ready`` high in half the cycles, and stalls on the submission, sense request, stream
       and write ports. Each group runs until it has had 12 first reads within one step of its
       best shift after reaching it, and fails after a budget of reads. Every group must reach
       the channel's best shift and stay within one step of it, and its corrections must match
       the channel at every shift and fall to the figure of the best shift
   * - ``test_throughput_with_tracking``
     - the throughput test's 200 production codewords, transfer model and ports, with tracking
       on. Firmware writes the best shift of eight groups drifted by -3 to +3 through
       ``TRACK_SHIFT`` before the traffic, so every read starts at a raw bit error rate of 1e-3,
       and the engine runs with a window of 4 and the reset fraction of 2 under the load, with
       ``lvl_ready`` high in half the cycles. The hard pool must sustain 36 user bytes per cycle
       between the first and last completion, and every delivered shift must stay within one step
       of its group's best

With ``KYL_LONG=1`` the convergence test runs seven groups drifted by -3 to +3, with a window of
8, a fraction of 2 and 48 first reads near the best shift after convergence. The short form takes
about 20,000 cycles and two to four minutes, the long form about 51,000 cycles and six to eleven
minutes, and the throughput test about 27,000 cycles and three to five minutes.

The drain and swap acceptance run of the ``top_drain`` suite tracks part of its traffic. Two
groups of the static ``mid`` code are stored on word lines drifted by -3 and +2 level steps, and a
third group takes pages of the swapped codes, whose data does not follow the shift. 40 % of the
jobs are tracked and 10 % more name a group with ``track_en`` clear. The engine runs with a
window of 4 and a fraction of 4, and ``lvl_ready`` is high in 30 % of the cycles. The run fails
when either drifted group never had a shift change delivered. Every other check of the run is
unchanged.

In ``test_acceptance_drains_and_swaps`` the completion port takes every record at once, so the
tracking model knows when each sample entered the queue and every tracking check holds to the
cycle. In ``test_acceptance_completion_backpressure`` the port holds records back and only the
engine changes shifts. The model then takes each sample from the cycle before its record is
seen. The engine adds samples in the order of their records, and a sample sensed at the shift
before a change is stale whether it enters within four cycles of the deciding sample or later, so
the outcome of every sample, the counters at the end and each group's sequence of shifts follow
from that order alone. A second model takes the same samples one at a time, and both must agree
on every outcome and shift. The rest is checked as follows, with W the longest wait of a sample
record from its last write response to the cycle before it was seen.

* The level updates of each group, in order, must be its shifts in the model in order, with
  changes that waited for the port merged, and must end with its last shift.
* The shift that a tracked job carries on its first sense request must be one that its group
  held from the cycle of its admission to W + 4 cycles later, and the job's later requests must
  carry the same shift.
* ``IRQ_STATUS.TRACK`` may read either way from W + 4 cycles before an engine change in the model
  to the cycle after it, and while the completion port has offered records for 4 cycles or more.

The round-robin order and the timing of the level-update port are not checked in this run.

Soft-core fill lines
--------------------

The ``test_soft_fill_lines`` module of the ``soft_core`` suite drives one soft core at its ports
with a model of the fill bus of Kyllini-LDPC configuration path, section Fill bus. The model
answers the raised lines of the core in random order, at times in the cycle of the open fill's
last word, and answers a dropped request in one of its two low cycles at random. It fails a test
when a waiting context's line is not up from the cycle after its claim, when a line is up with no
context waiting, when a line changes or falls before its answer other than in the cycle after its
context was freed, or when a dropped line rises within two cycles. Every decode is checked
against the model bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Stimulus
     - Covers
   * - ``test_host_line_beside_waiting_background``
     - a background claim whose line is held unanswered, then a host load into the other
       context, both context orders, the background job loaded or cancelled
     - the host line rises while the background line waits, and the host starts before the
       background fill is answered (K6)
   * - ``test_answer_in_last_word_cycle``
     - both lines up, one answered, the other answered in the cycle of the first fill's last word,
       both orders and every mix of host and background
     - a fill that opens in the cycle that closes another
   * - ``test_host_fill_after_background_last_word``
     - the background line answered first and the host line in the cycle of its last word, the
       host line raised before the background answer or while its fill streams
     - a host fill right after a background fill
   * - ``test_cancelled_background_drops_line``
     - a background context whose line is held unanswered, cancelled while loading or loaded,
       then a host load into the same context
     - the line falls within two cycles of the free, the host load opens and requests its own
       fill with ``host`` set (K7)
   * - ``test_dropped_line_answered``
     - the dropped request answered in the first or the second low cycle, with a complete cache in
       the other context
     - the fill of no job streams and writes nothing, the other context's cache stays whole, and
       the host fill follows it
   * - ``test_yielded_background_drops_line``
     - a loaded background context with an unanswered fill, yielded and its job handed back, the
       dropped request unanswered or answered in either low cycle, then a host load into the
       context
     - the drop after a hand-back

Soft-core contexts
------------------

The ``test_soft_contexts`` module of the ``soft_core`` suite drives one soft core at its ports. It
checks every state change of both contexts, and every decode against the model bit for bit. A
warm context holds the schedule cache of its job's profile and bank from an earlier decode, and a
cold one must fill it.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Stimulus
     - Covers
   * - ``test_host_contexts_in_load_order``
     - host jobs of six or more iterations in both contexts, with about one fill word in ten
       cycles: a cold context 1 loaded ahead of a warm context 0, then the warm context loaded
       ahead of a cold one
     - start order of two host contexts, wait for the load and schedule-cache fill of the first
   * - ``test_switch_to_placed_context``
     - a loaded background context and a switch repeated for the free context beside it, with a
       host job loaded there later or never
     - no background start while the switch names a free context; the host job starts first
       once loaded, and the background context once the requests stop (K1)
   * - ``test_switch_to_placed_context_at_preemption_point``
     - a running background context that meets a switch repeated for the free context at its
       next preemption point, with a host job loaded there later or never
     - the background context is suspended and the core waits for the host load, or resumes the
       background context once the requests stop (K1)

LLR generator marks and put-backs
---------------------------------

The ``llr_gen`` suite drives ``kyl_llr_gen`` alone with the bench of Kyllini-LDPC LLR generator,
section Verification, and follows the job marks, the kept loads and the put-backs at the ports.
Of its 23 tests, those below aim at the cancels of host launches.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Stimulus
     - Covers
   * - ``test_kept_background_load``
     - a background soft attempt of the production profile cancelled once for a host launch and
       launched again, and a host launch after 20 columns of that load
     - the next load is kept and the host load begins after it; the finished load clears the
       mark, so the load after it can be cancelled again (K5)
   * - ``test_marks_of_cancel_requests``
     - cancel requests for loading and queued launches, and for a kept load
     - a load cancelled by a request marks its job, a launch dropped while queued does not, and
       a request still stops a kept load
   * - ``test_host_behind_kept_load``
     - host launches at every cycle of the opening of a kept soft attempt
     - put-back before column 0 is picked, a wait for the rest of the load after it, and the
       longest host load behind a kept load
   * - ``test_put_back_while_reads_wait``
     - a host launch while the reads of a background load wait at the sense-buffer port
     - put-back with no cancel pulse and no return, and the load again after the host load
   * - ``test_put_back_boundary``
     - host launches at every cycle of the opening of a load that is not kept
     - put-back of a load that offered no column by the second cycle after the launch, cancel
       after the core takes the offered column, and nothing of a put-back load at the core (K2)
   * - ``test_put_back_held_at_column_0``, ``test_put_back_kept_held_at_column_0``
     - a background load, not kept or kept, whose core holds ``load_ready`` low at column 0 when
       a host launch arrives
     - put-back, the host load first and the load completed later; a kept load stays kept, and a
       put-back load dropped while queued leaves its mark clear (K2)
   * - ``test_cancel_request_during_put_back``
     - cancel requests for a load being put back and for the host launch
     - the load is returned without a pulse and its job marked, or the host launch is dropped
       and the load starts again (K2)
   * - ``test_column_0_held_when_host_arrives``
     - a column 0 already offered when a host launch arrives
     - the load counts as opened: cancelled with a pulse once the core takes the column, or,
       when kept, waited for
   * - ``test_random_relaunch``
     - random launches, returned jobs launched again, cancels and stalls
     - marks set, kept and cleared as the rules give, with at least one put-back

Cross-page parity
-----------------

Cross-page parity is specified and not yet in ``kyl_top``, so none of its top-level tests is
written yet. They are planned for a ``top_parity`` suite whose model keeps the four accumulators as
the interface document gives them (section Cross-page parity): an image per accumulator, its fresh
flag, word count and counts, a record per member job, and the admission rules with the live counts.
The model XORs each member stream's decisions into the image of its accumulator at the verdict and
counts each member at the entry of its record, and every combine is decoded by the soft decoder
model with the LLRs of Combine jobs. The testbench reads the accumulators only through the
completion records and ``PAR_STATUS`` and ``PAR_COUNTS``. Stripes are built by the encoder of the
model: data pages of random data, and a parity page that is their XOR, CRC field included.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test (not yet written)
     - Stimulus and checks
   * - ``test_parity_stripe_even_odd``
     - X1. Stripes of 2 and 3 data pages at the production profile, each page a member with the
       parity page marked for the even stripe. One page of each stripe is then rebuilt by a combine
       with its read sensed and with its read lost, the parity page among the rebuilt targets.
       Host data, completions and counts equal the model's.
   * - ``test_parity_lost_read_weight_zero``
     - X1. A lost-read combine of an accumulator with a lost member, and one whose map has weight 0
       for its failed count, are rejected; a sensed combine of the same accumulator is admitted.
   * - ``test_parity_member_last_miscorrects``
     - X2. A member whose step-16 decode reaches a wrong codeword, forced with a test code of small
       distance: it is committed and counted failed, and the image equals the model's.
   * - ``test_parity_abort_around_commit``
     - X3. Aborts of a member in every cycle from 20 cycles before its verdict to 20 cycles after
       its completion; counts equal the model's in each run.
   * - ``test_parity_dma_error_after_commit_and_drop``
     - X3. SLVERR on a member's data write after a committed stream and after a dropped
       miscorrection stream: status DMA error, counted added and lost.
   * - ``test_parity_weight_bank_swap``
     - X4. A commit of the LLR table with new weights during a combine's load, between a cancelled
       load and its reload, and before the restart of a combine handed back by a drain; the job
       decodes with its bound weight.
   * - ``test_parity_rebuild_rate``
     - X5. Stripes of 4 and 16 members at the production profile with a rebuild per stripe,
       reporting the hard pool's rate over the members per stripe and the combining rate on the
       soft pool within the background share.
   * - ``test_parity_admission_rules``
     - Every rejection rule of Admission, each also in the cycle after the submission or free
       that changes its outcome, against the model's live counts.
   * - ``test_parity_open_close_meetings``
     - ``PAR_OPEN`` and ``PAR_CLOSE`` with their first access cycle around the check of a
       submission and around the entry of a member's record, each cycle from two before to two
       after; refusals and status equal the model's.
   * - ``test_parity_length_mismatch``
     - Members of two profiles into one accumulator, and a combine of a third profile: the second
       length is dropped and counted lost, and the combine is rejected.
   * - ``test_parity_member_streams_interleaved``
     - Member streams of all four accumulators with streams of other jobs in between, and a member
       stream that waits for the verdict of its accumulator while other streams pass.
   * - ``test_parity_drain_combine``
     - Drains of the soft core that holds a host and a background combine context.
   * - ``test_parity_reset_mid_stripe``
     - Reset during a member stream, between a stream and its verdict, during a combine load and
       around ``PAR_OPEN``; afterwards every accumulator reads closed and fresh and a new stripe
       runs as the model gives.

The unit suite ``parity`` drives ``kyl_parity`` alone, acting as the output arbiter, the
post-decode check, the write master, the job table and the LLR generator. Its expected values come
from the bit-exact parity model of the model package (``dv/model/kyl_model/parity.py``), which the
testbench drives with the same streams, checks, frees, opens and reads that it gives the unit. The
model takes a verdict when its check is offered and a free, an open or a read in the cycle that
drives it. Every output is compared in every cycle: each check forwarded in order and unchanged,
the settle pulse and counter event with the first offer of a member stream's check, the fresh
flags, word counts and counts of all four accumulators, and the data of every read below the word
count. The stimulus is drawn from the seed, and the unit starts from the random start state of the
seed.

The model is transaction-level, so the testbench checks the cycle rules of Kyllini-LDPC units,
section Stream and verdict, itself. A check taken in cycle c is offered in c + 2, or in the cycle
after check_out's earlier check was taken if that is later. The rule that a verdict waits while the
stream's last word is still to be written does not say whether a verdict in t + 2 waits for the
write at the end of that cycle, so a member check taken in t + 1 may be offered one cycle later;
the unit takes that cycle. A commit, a free and an open take effect at the end of their cycle and
are compared from the next. Read data follows ``rd_valid`` by two cycles and shows the accumulator
as it was in the cycle of the read, so a read in the cycle of an open returns the old image. The
next member stream of an accumulator may start in the cycle of its verdict, and the tests that
drive it count those meetings.

The testbench keeps to the rules of the block around the unit. It drives no open in the cycle of
a free of the same accumulator, which the job table never does (Kyllini-LDPC interface, section When
requests meet) and which the unit stops on with an assertion. It holds at most 16 streams that
wait for their verdicts, and it reads no accumulator with a member stream queued, in flight or
waiting for its verdict.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``test_stream_xor``
     - Member streams of random words into each accumulator, committed; every image read back
       through ``rd_valid`` equals the model's.
   * - ``test_commit_and_drop``
     - Streams with passing and failing CRC at steps below 16 and at step 16, failed streams, and
       streams of one word more or fewer than the word count.
   * - ``test_fresh_reads``
     - Reads of fresh accumulators from the start state, after an open and after a reset with
       streams and verdicts in flight, over RAM content left by earlier streams, return zero.
   * - ``test_counts_at_free``
     - Frees of members with each record, and of members that committed nothing; the lost count
       saturates at 255, and the added and failed counts of one accumulator both reach 255.
   * - ``test_verdict_meets_stream``
     - The next member stream of an accumulator granted at its predecessor's check, with streams
       of another accumulator and of other jobs between them.
   * - ``test_verdict_and_stream_in_one_cycle``
     - The first beat of the next member stream of an accumulator in the verdict cycle of the
       previous one, committed or dropped, for streams of 1, 2, 9 and 76 words, with reads of the
       other accumulators beside them; every such pair meets. Streams of another accumulator and
       of other jobs pass while a verdict is pending.
   * - ``test_back_to_back_streams``
     - Forty member streams of one accumulator, each granted in the cycle of its predecessor's
       settle pulse, with checks one or two cycles after the last beat and streams of other jobs
       naming the same accumulator between them.
   * - ``test_four_accumulators_interleaved``
     - Member streams of the four accumulators in turn with streams of other jobs between them,
       all four waiting for verdicts at once and check_out held back at random, then checks 40
       cycles late so that 16 streams wait.
   * - ``test_last_decode_commits_failed_crc``
     - X2. Members whose streams of earlier steps fail their CRC and are dropped, and whose step-16
       stream fails its CRC with ``failed`` clear (a miscorrection) or set, or passes: the step-16
       stream is committed, counted failed or added at the member's free, and the images equal
       the model's.
   * - ``test_counts_follow_record_at_free``
     - X3 inside the unit. Members committed as added or failed, members whose stream was
       dropped and members with no stream, freed from the cycle of the settle pulse to 40 cycles
       later, also in the cycle of another member's commit and in consecutive cycles for other
       accumulators; a second free of a member counts it lost.
   * - ``test_stream_of_another_length``
     - Streams of more and fewer words than the word count, with a passing CRC below step 16 and
       at step 16 with either CRC, are dropped; a drop into a fresh accumulator sets nothing, and
       the first commit after an open sets the word count, for counts of 1, 10, 40 and 76.
   * - ``test_open_around_frees``
     - Opens of an accumulator two cycles and one cycle before and after the free of its member,
       an open of another accumulator in the cycle of the free, and an open between a member's
       commit and its free, after which the member is counted into the cleared counts.
   * - ``test_reset_mid_stream``
     - Reset of one to three cycles during a member stream's beats, between its last beat and its
       check, between the check and its offer, and while check_out holds it; every accumulator is
       then fresh with zero counts, a member committed before the reset is counted lost, and the
       next stream pairs with the next check.
   * - ``test_fresh_combining_read``
     - Reads of fresh accumulators from the start state and after a dropped stream into them, and
       reads in each cycle from three before to three after an open: in the open's cycle and
       before it the old image, after it zero.
   * - ``test_random_traffic``
     - 4,000 cycles of members of random ladders into random accumulators, freed once judged,
       opens and reads of accumulators with no live member, and streams of other jobs.

``make test SUITES=parity`` passed all 15 tests on the simulator at seeds 1, 2 and 3 and with
``FOUR_STATE=1`` at seed 1, and on Verilator (``SIM=verilator``) at seeds 1, 2 and 3, on commit
``dc8b44b``. Six changes planted in a copy of the model (step-16 streams with a failing CRC
dropped, ``failed`` ignored in the record, counts kept by an open, records kept by a free, no
length check, and the fresh image not taken as zero in a stream) each failed 1 to 10 of the
tests. Before the suite took the model, four changes planted in a copy of the RTL each failed one
to three of its first five tests on commit ``75dead1``; they were not applied again.

Unit corner cases
-----------------

These unit tests cover cases that the other unit tests reach only by chance. Each decode is
checked against the model bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Stimulus
     - Covers
   * - ``test_load_after_cancel_waits_for_fill``
     - a load cancelled after its first beat while its schedule-cache fill arrives slowly, then
       a load of another profile into the same context
     - a load opens only into a context whose cache has no fill outstanding
   * - ``test_fill_request_host``
     - host and background loads of three profiles into alternating contexts
     - ``host`` of every fill request equals ``load_desc.host``
   * - ``test_commit_in_claim_cycle``
     - a commit of the bank that a load claims, in the cycle of its first beat
     - the new tag is dropped, so the next load of that bank fills again
   * - ``test_short_noisy``
     - four noisy codewords of Z = 64 and Z = 128, one-sense and three-sense, budgets 6 to 9
     - soft decode, quickly, for the mutant table
   * - ``test_largest_soft_list``
     - a profile of 20 by 160 blocks at Z = 64 with 1,024 circulants: two clean codewords, three
       that the model corrects in more than one iteration and one it cannot, on both contexts
     - soft list, layer records and posteriors at the size limits
   * - ``test_longest_soft_list``
     - a profile of N = 38,912 at Z = 256 with 1,024 circulants on 20 rows: a clean, a corrected
       and an uncorrectable codeword on both contexts
     - every lane of the edge signs, layer records and posteriors in use at the size limits
   * - ``test_no_request_around_reset``
     - the scheduler in reset and in its first cycles after it, with nothing placed
     - no switch, yield or cancel without a context to act on

The first six are in the ``test_soft_corners`` module of the ``soft_core`` suite, and the last is
in the ``test_sched_reset`` module of the ``sched_soft`` suite.

Slot allocator
--------------

The ``recovery_alloc`` suite drives ``kyl_recovery_alloc`` alone and checks it against a model of
the slot states and queues written from Kyllini-LDPC slots, ingest and sense buffer. In ``kyl_top``
only the slots of a job that completes with a read error while packets into them are outstanding
enter the release-pending state, which ``test_soft_attempt_read_error_with_sensings_open`` of
``test_top_corners`` and the failed-sensing tests of ``test_top_read_faults`` reach, and
``test_release_rules`` meets every case of it.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Stimulus
     - Covers
   * - ``test_release_rules``
     - 6,000 cycles of single-slot host and background requests, packet ends and releases of one
       to three slots, which name held slots, slots whose packet is outstanding and slots whose
       packet ends in the same cycle, each case at least 20 times
     - each released slot is free from the cycle that the slots document gives, and the free and
       background counts, the granted slot, job and sequence number, and the job named at each
       packet end agree with the model
   * - ``test_abort_of_waiting_reads``
     - abort marks on single-slot reads that wait at the head and deep in the host and background
       queues; the ids submitted again while the dropped entries still wait, in the same class and
       in the other
     - no request once the mark is seen, drops with no slot, lowest job first; each new read
       granted once in its class, taking over its entry in the same class (F2, F3)
   * - ``test_cancel_beside_gathering_cancel``
     - the drop of a waiting single-slot read in the cycle of an aborted gathering request's
       cancel
     - the drop in the next cycle without a packet end, each cancel naming its job once
   * - ``test_failed_gathering``
     - a failed packet into a slot of the gathering request, also in a cycle with a free slot,
       and one of another job
     - the request stops in the cycle the packet ends with the slots it holds, another job's
       failure leaves it, and the next request gathers
   * - ``test_abort_of_waiting_soft_attempt_and_reread``
     - abort marks on a soft attempt behind the gathering request and on a re-read that waits for
       room in the sense request FIFO; two dropped soft attempts' ids submitted again, in the
       same class and in the other
     - both dropped without a freed slot or room, the soft attempt with no slot and the re-read
       with its slot; take-over in the same class, a new entry at the end in the other (F1, F4)
   * - ``test_abort_and_failure_traffic``
     - 20,000 cycles of single-slot, gathering and re-read requests of both classes in phases
       that hold packets back and that end them, abort marks, failed packets and ids submitted
       again soon after their drops
     - agreement with the model in every cycle, no grant after a mark is seen or a read ended, and
       each named case met (F1 to F4)

Profile store
-------------

The ``profile_store`` suite drives ``kyl_profile_store`` alone, with a requester on every fill
line and the table words of the configuration manager, and checks its fill bus cycle by cycle
against a model written from Kyllini-LDPC configuration path, section Fill bus. The bench reads
the number of lines from the width of ``fill_req_valid``, so it also runs on a store with one line
per core. Each requester holds its request until it is answered. A table word reaches the store at
most once in three cycles and is written only into a bank that no request or fill names. A
profile's other bank is written whole and swapped in once its fills have ended.

The model takes the requests into flops, grants a line whose request has ``soft_list`` and
``host`` set ahead of the others, each class in rotation from the line after the last one granted,
and answers in the next cycle. It reads a word in every cycle from the answer on, except in the
cycle of a profile table word, and sends each word two cycles after its read. The next grant comes
in the cycle after the last read. The rotation's start after reset is not specified, so the first
grant may go to any line that the rule allows and sets it. Every test checks the following in
every cycle.

* ``fill_req_ready`` and every fill word agree with the model, and all copies of ``fill_word``
  are equal.
* An answer goes to a raised line, at least two cycles after its request rose, never in the same
  cycle as another and never before the last word of the previous fill.
* The first word of a fill comes two or more cycles after its answer, and every word for a core
  belongs to the fill answered last, in an earlier cycle, on one of its lines.
* Each fill sends header words 0 and 1 and then the list that its request names (from index 64,
  ceil(``soft_count`` / 4) words, or from index 512, ``hard_words`` words), the data last written
  there and ``last`` on its final word.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Stimulus
     - Covers
   * - ``test_fill_traffic``
     - 50,000 cycles of requests of the cores' kinds (hard lines without ``soft_list`` or
       ``host``, soft lines with ``soft_list`` and ``host`` in half of them), both lines of a
       soft core often raised in one cycle, phases of light and heavy load, table words of every
       table and about 150 bank swaps
     - host lines ahead of others and in rotation, rotation among raised lines, grants in the
       cycle after a last read, profile and other table words during fills, an answer in the
       cycle of its core's last word, the longest soft and hard lists
   * - ``test_fill_request_fields``
     - 20,000 cycles as above with ``soft_list`` and ``host`` drawn at random on every line
     - the request's fields alone choose the list and the host class
   * - ``test_host_fill_after_hard_fill``
     - lines 6 (background) and 7 (host) and hard lines 1 to 5 raised in one cycle while line
       0's hard fill streams
     - line 7 answered in the cycle of line 0's last word, then lines 1 to 6 in rotation
   * - ``test_table_words_during_fill``
     - profile, LLR and retry words at their highest rate during a hard and a host soft fill
     - each profile word delays its fill by one cycle, other table words by none
   * - ``test_list_lengths``
     - headers of one to five soft entries and 1,021 and 1,024, and of one to three, 511 and 512
       hard words
     - the shortest and longest lists that a commit accepts
   * - ``test_list_lengths_out_of_range``
     - headers with counts that a commit refuses: zero, and 1,025 to 2,047 soft entries and 513
       to 1,023 hard words
     - an empty list, and lists cut to 256 soft or 512 hard words

Coverage
--------

``make coverage`` is the run of every suite of ``make test`` on Verilator, built with
``--coverage-line`` into ``build/coverage``, its own folder and models. Each simulation writes its
coverage data beside its ``results.xml``, ``verilator_coverage`` merges the data of the run and
writes annotated sources, and ``dv/coverage/coverage_table.py`` writes the table
``build/coverage/coverage.rst`` with a list of every point not hit beside it. The target fails when
a suite fails other than as listed, when a figure is below its target, when a cover point is not
hit, and when an exclusion matches no point or one of its points was hit.

The table has one row per file of ``rtl/``, and each file holds one unit or package. Points are
summed over every instance and parameter set of a file in every suite, so a unit counts as covered
by its own suite and the top-level suites together. A line is hit when any block that holds it ran,
as lcov counts lines. A branch is one arm of an ``if``, a ``case`` item or a conditional operator.
Continuous assignments carry no point on Verilator, so the figures are those of procedural code.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - lines of ``rtl/``
     - 95 %
   * - branches of ``rtl/``
     - 90 %
   * - lines of each unit
     - 90 %
   * - cover points (section Cover points)
     - every one hit

Every point that the suites left unhit was read against the RTL. Most were then hit by the tests
below, and those that no test can reach are entered in ``dv/coverage/exclusions.txt`` with their
reason: a function that runs only at elaboration or only in
assertions, a ``default`` arm of a case that lists every state, a saturation beyond any reachable
value or past any simulation's length, a path that the connections of ``kyl_top`` or the commit
rules rule out, and case items and if arms that end in ``return``, which Verilator 5.052 counts as
never hit although the function's block is hit on every call. The table gives every figure with and
without the exclusions, and lists each exclusion with its reason and the points it removes.

Verilator evaluates combinational blocks from the random start state before the first reset. The
``default`` arms of the engine state case of ``kyl_hard_engine`` and of the context state case of
``kyl_soft_ctx`` therefore count as hit in the top-level suites, although no state that reset and
the transitions give reaches them. The same holds in the ``top_start`` suite for the ``default``
arm of the hard-core dispatch state of ``kyl_sched`` (hit twice at seed 5) and for that of the
event kind case of ``kyl_job_step`` (seed 9), whose event register in the job table has no reset
and holds its start value until the first event. These arms are not excluded, because an
exclusion whose point was hit fails the target. The start state also hits the saturation arm of
the 1-to-0 sum in the reference of the decision-rule assertion of ``kyl_track``, which the
default run reaches in no other way.

The tests added for coverage are ``test_hard_core_corners`` of the hard-core suite (loads that
pause for most cycles, codes of two and three block columns whose hard list comes round while
decisions still land, decodes that succeed in their last allowed sweep), ``test_top_corners`` of
the top-level suite (aborts of jobs waiting for a hard or a soft core, a profile without user data
or metadata, a ring write error among long and short outputs, a failed sensing of the soft
attempt beside two held ones, a commit whose setup phase follows at once the table store it makes
current, and a miscorrection count that passes 15) and ``test_drain_unloading`` of the ``top_drain`` suite (a soft core drained while
a context unloads), and ``test_window_read_at_window_end`` of the ``top_track`` suite (window
reads that meet the sample which ends the window in the engine's pipeline). The branch of
``kyl_cpl`` that no earlier test hit, a ring write error while
the next ring write is offered, is hit once in the simulation of ``test_top_errors``. Coverage is
counted per simulation, and the test of that module written for the branch,
``test_ring_offered_write_at_error``, is the one that notes the condition at the ports.

``make coverage`` ran at commit ``184c12e`` with two jobs in 5,902 s (1 h 38 min) wall, 5,900 s
of it in the suites, on a machine shared with other work. All 61 shards of the 11 suites ended
with exit status 0. Of their 270 tests 268 passed, and the 2 that failed are the macro model
checks of the cells suite listed for Verilator. No test failed on Verilator alone. The table
failed on 10 exclusions that matched no point, because their lines had moved, and on 3 excluded
lines that were hit: a line of the LLR queue that its default arm had left, and the two lines of
the dispatch default of ``kyl_sched``. The exclusions were then moved to their lines, the two
defaults that the start state reaches were dropped, and the default arm of the LLR queue's
pending flags was added. Apart from these, the run left 2 points unhit. Of the two, the
window read that meets a restarting sample is hit by ``test_window_read_at_window_end``. The
other, the count saturation of the decision-rule reference, is excluded for the reason of the
engine's own count saturation. ``make coverage COVERAGE_SUITES=top_track`` then ran the
tracking suite again at commit ``4dffe78`` (27 tests passed), and ``make coverage-report`` at commit
``73248d4`` merged it with the other ten suites of the first run, whose RTL and tests had not
changed.

The run of every suite was made again on commit 8a6c814, whose RTL is that of commit 418ebb6 with
the fill line of each soft context, in 47 min 55 s with five jobs on a machine shared with other
work. Every test passed on Verilator except the two macro model checks listed for Verilator and the
listed known failure of the ``profile_store`` suite. The table fails on the package of cross-page
parity, whose two combining functions no unit of ``kyl_top`` calls yet, so its 10 lines and 8
branches are unhit and it fails the target of every unit. No other point is unhit.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - lines of ``rtl/``
     - 2,778 of 2,788 (99.6 %), 95.7 % without the exclusions
   * - branches of ``rtl/``
     - 1,668 of 1,676 (99.5 %), 98.3 % without the exclusions
   * - lowest unit
     - ``kyl_par_pkg`` at 0.0 % of its lines, every other unit at 100.0 %
   * - exclusions
     - 30
   * - cover points
     - 87 of 87 hit

The saturation of the 0-to-1 and 1-to-0 accumulators of ``kyl_track`` is reachable at the ports
and is not excluded. Verilator counts the conditional operators of the add path in every
evaluation, also while the sample register still holds its start value, so a hit there does not
show a saturation. ``test_accumulator_saturation`` saturates the 0-to-1 accumulator at the ports,
and the 1-to-0 accumulator only with ``KYL_LONG=1``, which ``make coverage`` does not set. That
long form passed on Verilator with coverage in 875 s at commit ``4dffe78`` and hit the 1-to-0
saturation arm of the decision-rule reference, which the ``top_track`` suite of the default run
does not hit.

Simulators
----------

Every suite runs on the simulator and, with ``SIM=verilator``, on Verilator. Verilator also
measures line and branch coverage (section Coverage). It builds one model for each top
level, file list and option set, and the shards of the top-level suites share it. The testbench
uses the same calls and probe paths on both, so a difference in a result points at one of the
differences below.

.. list-table::
   :header-rows: 1

   * - Difference
     - Simulator
     - Verilator
     - Effect on the suites
   * - start state
     - two-state random values in the module named by the suite and below, drawn from the seed
     - every variable random (``--x-initial unique`` and ``+verilator+rand+reset+2``), drawn from
       the seed
     - the same seed gives different start values, so a result that depends on state before reset
       differs between the two
   * - unknown values
     - four-state
     - two-state
     - the checks for unknown bits on ports and probes can fail only on the simulator, and with
       ``FOUR_STATE=1`` a unit suite starts from X on the simulator and from zero on Verilator
   * - macro models
     - checked
     - cannot be checked
     - ``macro_regfile_model`` and ``macro_sram_model`` of the cells suite need unknown read data,
       so they fail on Verilator by design and are listed in
       ``dv/tests/known_failures.verilator.txt``, which ``make test`` reads with ``SIM=verilator``
   * - clock start value
     - X in the cells suite, which becomes 0 at time 0
     - 0 from the start in the cells suite
     - a change to 0 at time 0 counts as the first falling edge of the reset wait, so the first
       test of the cells suite holds reset one cycle less on the simulator and ends 2.5 ns
       earlier. The unit testbenches write the clock low before the first evaluation (section
       Random start state), so their first tests last as long on both (``test_error_free`` of the
       hard-core suite at seed 5 ends at 2,220 ns on each). No verdict changes
   * - combinational loops
     - none reported
     - the stage arrays of the hard and soft rotators are reported as circular
       (``UNOPTFLAT``) because Verilator orders them as whole arrays
     - slower evaluation only
   * - build
     - compiled at each run
     - a ``kyl_top`` model takes about 17 minutes to compile, once per change of the RTL, and a
       unit model under a minute
     - none on results

``make coverage`` ran every suite of ``make test`` on Verilator at commit ``31c98c9``, with the RTL
of release 1.0, seed 1 and three jobs at a time on a machine shared with other work.
The run was stopped before its three soft-share shards ended, and those three were run again
alone into the same folder and merged by ``make coverage-report``.
The simulator column is the CI run of commit ``b91492f``. The tests added between the two commits
ran on the simulator only. The Tests column counts the tests of each suite in ``make test`` now, and
the tests added after a run are given as not run in its column.

.. list-table::
   :header-rows: 1

   * - Suite
     - Tests
     - Simulator
     - Verilator
   * - ``cells``
     - 25
     - 22 passed, 3 added later not run
     - 20 passed, 2 listed, 3 added later not run
   * - ``hard_core``
     - 19
     - 19 passed
     - 19 passed
   * - ``soft_core``
     - 34
     - 32 passed, 2 added later not run
     - 30 passed, 4 added later not run
   * - ``llr_gen``
     - 23
     - 14 passed (13 of them still in the suite), 10 added later not run
     - 14 passed (13 of them still in the suite), 10 added later not run
   * - ``sched_soft``
     - 18
     - 18 passed
     - 16 passed, 2 added later not run
   * - ``recovery_alloc``
     - 6
     - 1 passed, 5 added later not run
     - not run
   * - ``parity``
     - 15
     - added later, not run
     - added later, not run
   * - ``top``
     - 81
     - 57 passed, 24 added later not run
     - 54 passed, 27 added later not run
   * - ``top_sched``
     - 51
     - 43 passed, 8 added later not run
     - 42 passed, 9 added later not run
   * - ``top_drain``
     - 25
     - 24 passed, 1 added later not run
     - 24 passed, 1 added later not run
   * - ``top_track``
     - 27
     - added later, not run
     - added later, not run

No verdict differs apart from the two macro model checks of the cells suite, which need unknown
values and are listed in ``dv/tests/known_failures.verilator.txt``. The ``kyl_top`` build on
Verilator warns only of ``UNOPTFLAT``, on the stage arrays of the hard and soft rotators.

Random start state
~~~~~~~~~~~~~~~~~~

The ``top_start`` suite runs ``test_start_state`` once for each of the seeds 2, 5 and 9, whatever
``SEED`` is given, with the whole block started from the values of that seed. After the first reset
every control output must be known for 20 cycles, and eight production codewords at a raw bit error
rate of 1e-3 are then decoded and checked against the model, about 6,000 cycles in all. The shards
are named ``test_top_start.seed2`` and so on.

The unit suites start their unit from random values as well (the module named by
``SUITE_RANDOM_INIT`` and below), and CI runs them at seed 1. Only the first test of a simulation
meets the start state, because every later test begins with a reset of its own. Five more suites
run that first test once for each of the seeds 2, 5 and 9, as ``top_start`` does. Each takes the
test module from the unit suite's folder and names the one test it runs by ``SUITE_FILTER``.

.. list-table::
   :header-rows: 1

   * - Suite
     - Unit
     - Test
   * - ``hard_core_start``
     - ``kyl_hard_core``
     - ``test_hard_core.test_error_free``
   * - ``soft_core_start``
     - ``kyl_soft_core``
     - ``test_soft_core.test_error_free_every_z``
   * - ``llr_gen_start``
     - ``kyl_llr_gen``
     - ``test_llr_gen.test_reset_state``
   * - ``sched_soft_start``
     - ``kyl_sched``
     - ``test_sched_reset.test_no_request_around_reset``
   * - ``recovery_alloc_start``
     - ``kyl_recovery_alloc``
     - ``test_recovery_alloc.test_release_rules``

A whole second seed of the five unit suites was not added to CI, because it would cost about as
much as their run at seed 1, about 8 minutes of CPU time on the simulator, where the 15 shards of
the start suites take 44 s.

On Verilator a random start can also give a clock edge at time 0, because a top-level port and
its copy inside the top module draw separate start values and the edge detector starts from the
copy. ``rst_n`` is random at that edge too, so before the first reset an assertion could see the
start state either with ``rst_n`` low, where the port checks of ``kyl_top`` in reset fired (seed 2,
APB ready), or with it high, where any other check could fire (seed 5, the pointer of a
sense-buffer arbiter). Neither came from the RTL. The assertions of ``kyl_top`` are therefore off
until the first clock edge in reset after ``rst_n`` has fallen.

The unit testbenches write ``rst_n`` and the clock low at once, before the simulator first
evaluates the start state, so reset is held from time 0. cocotb queues a write made in the usual
way to the read-write region of the time step, which comes after that evaluation. With queued
writes every unit suite
stopped at time 0 on Verilator at seed 5, each on an assertion of its own unit with ``rst_n`` still
high, while seeds 2 and 9 passed:

.. list-table::
   :header-rows: 1

   * - Suite
     - Assertion at time 0, seed 5
   * - ``hard_core``
     - read address of a decision bank of a codeword buffer (``kyl_hard_cwbuf``)
   * - ``soft_core``
     - write address of a posterior memory (``kyl_soft_post``)
   * - ``llr_gen``
     - level of a word FIFO
   * - ``sched_soft``
     - one-hot identifier of a class winner of the soft election
   * - ``recovery_alloc``
     - level of the background queue

Every assertion of these units is disabled while ``rst_n`` is low, so they need no gate like that of
``kyl_top``.

.. list-table::
   :header-rows: 1

   * - Suites
     - Simulator
     - Result
     - Time
   * - ``top_start``
     - simulator
     - 3 passed
     - 16 to 24 s per shard, 47 s of CPU time for the three with compilation
   * - ``top_start``
     - Verilator
     - 3 passed
     - 29 to 45 s per shard once the model is built, about 10 minutes for the model
   * - the five unit start suites
     - simulator
     - 15 passed
     - 44 s of CPU time for the 15 shards with compilation, 45 s at two jobs
   * - the five unit start suites
     - Verilator
     - 15 passed
     - 40 s of CPU time for the 15 shards, 51 s at two jobs, with the unit models built
   * - the five unit suites, seed 1
     - simulator
     - 84 passed
     - 8.7 minutes of CPU time together with the start suites, 7 min 30 s at two jobs
   * - the five unit suites, seeds 2, 5 and 9
     - Verilator
     - 84 passed at each seed
     - 8.7 to 9.5 minutes of CPU time a seed, 6 min 7 s to 7 min 44 s at two jobs, with the unit
       models built

The unit rows were measured by ``make test SUITES=<suites> SIM=<simulator> SEED=<seed> -j2`` on
commit 3f99fc0, on a machine shared with other work.
