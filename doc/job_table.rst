Job table and hard-pool scheduler
=================================

The job table ``kyl_job_table`` holds the 128 jobs, indexed by job id, and runs the recovery ladder
of each. The fields that elections read every cycle are kept in flops: the job state, class,
absolute deadline, the ``since`` time and the abort mark. The wait and execution totals are kept in
a totals RAM and all other fields in a payload RAM (both ``kyl_ram_2p``, 128 words), which are
accessed by a four-stage event pipeline. The table exports
two eligibility vectors, one per pool. The scheduler ``kyl_sched`` reads the election fields,
elects one job per class for the hard pool and dispatches at most one job per cycle to the lowest
free hard core that can take it. Soft dispatches come from the scheduler's soft-pool election, and
the table answers each with a launch to the LLR generator.

Ports
-----

.. list-table:: ``kyl_job_table``
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Function
   * - ``sub_valid``, ``sub_ready``, ``sub_data``
     - in, out, in
     - ``sub_t``
     - submission
   * - ``cur_profile_bank``, ``cur_profile_gen``, ``prof_valid``
     - in
     - 4, 4 × 8, 4
     - current bank, generation and validity of each profile
   * - ``cur_llr_bank``, ``cur_retry_bank``
     - in
     - 1 each
     - current LLR-map and retry bank
   * - ``ref_inc_valid``, ``ref_inc_profile``, ``ref_inc_binding``
     - out
     - 1, 2, ``kyl_binding_t``
     - references raised by an admission
   * - ``ref_dec_valid``, ``ref_dec_profile``, ``ref_dec_binding``
     - out
     - 1, 2, ``kyl_binding_t``
     - references released with a completion
   * - ``retry_bank``, ``retry_list``, ``retry_index``
     - out
     - 1, 3, 4
     - offset lookup of a re-read, from flops
   * - ``retry_offset``
     - in
     - 8
     - answer of the offset lookup, from a flop of the profile store in the next cycle
   * - ``retry_lengths``
     - in
     - ``retry_len_t`` [2][8]
     - length of every retry list of both banks, from the flops of the profile store
   * - ``prof_hdr``
     - in
     - ``kyl_prof_hdr_t`` [4][2]
     - profile headers, for the packet length
   * - ``hard_eligible``, ``soft_eligible``
     - out
     - [128] each
     - the job waits for a hard or a soft decode and is on no core; flops written with the job
       state
   * - ``job_abort_mark``
     - out
     - [128]
     - the job has an abort pending
   * - ``job_class``, ``job_deadline``, ``job_since``
     - out
     - [128] each
     - election fields
   * - ``now``
     - out
     - 32
     - free-running cycle count
   * - ``hard_dispatch_valid``, ``hard_dispatch_job``, ``hard_dispatch_core``
     - in
     - 1, 7, 3
     - hard dispatch, always taken
   * - ``soft_dispatch_valid``, ``soft_dispatch_job``, ``soft_dispatch_core``,
       ``soft_dispatch_ctx``
     - in
     - 1, 7, ``soft_idx_t``, ``ctx_idx_t``
     - soft dispatch to a free context, always taken
   * - ``launch_valid``, ``launch_ready``, ``launch_data``
     - out, in, out
     - ``kyl_hard_launch_t``
     - launch to the hard loader
   * - ``soft_launch_valid``, ``soft_launch_ready``, ``soft_launch``
     - out, in, out
     - ``kyl_soft_launch_t``
     - launch to the LLR generator
   * - ``read_req_valid``, ``read_req_ready``, ``read_req``
     - out, in, out
     - ``kyl_read_req_t``
     - read of a step
   * - ``read_done_valid``, ``read_done_ready``, ``read_done``
     - in, out, in
     - ``kyl_read_done_t``
     - read of a step ended, through an input register
   * - ``slot_release_valid``, ``slot_release_count``, ``slot_release_slots``
     - out
     - 1, 2, 3 × 6
     - slots of a completed job, or the slot given up for the soft attempt
   * - ``hard_result_valid``, ``hard_result_ready``, ``hard_result``
     - in, out, in
     - [6], ``kyl_dec_result_t``
     - failed decode of each hard core, through an input register
   * - ``soft_result_valid``, ``soft_result_ready``, ``soft_result``
     - in, out, in
     - [2], ``kyl_dec_result_t``
     - failed decode of each soft core, through an input register
   * - ``soft_return_valid``, ``soft_return_ready``, ``soft_return``
     - in, out, in
     - [2], ``kyl_soft_return_t``
     - job handed back by each soft core, through an input register
   * - ``llr_return_valid``, ``llr_return_ready``, ``llr_return``
     - in, out, in
     - ``kyl_soft_return_t``
     - job handed back by the LLR generator, through an input register
   * - ``out_done_valid``, ``out_done_ready``, ``out_done``
     - in, out, in
     - ``kyl_out_done_t``
     - output of a step written, through an input register
   * - ``cpl_valid``, ``cpl_ready``, ``cpl_data``
     - out, in, out
     - ``cpl_t``
     - completion record to the completion queue
   * - ``abort_valid``, ``abort_job``, ``abort_ack``, ``abort_refused``
     - in, in, out, out
     - 1, 7, 1, 1
     - abort request
   * - ``evt_dup``, ``dup_job``
     - out
     - 1, 7
     - duplicate submission
   * - ``evt_rejected``, ``evt_miscorrection``, ``evt_uncorrectable``, ``evt_completion``
     - out
     - 1 each
     - counter events
   * - ``evt_hard_decode``, ``evt_hard_fail``
     - out
     - 6 each
     - counter events by hard core

The type parameters ``sub_t`` and ``cpl_t`` default to ``kyl_sub_t`` and ``kyl_cpl_t``. A
replacement must have at least the fields of the default, with the same names and widths.

Each of the thirteen event channels from other units (``read_done``, ``out_done``, ``llr_return``,
and ``hard_result``, ``soft_result`` and ``soft_return`` of every core) enters the table through a
``kyl_rx_slice`` of two entries. Its ready is a flop and its valid and data pins go straight into
flops, so the whole channel is registered at the table's side. The register takes a beat in every
cycle while the event stage keeps up, and it offers a beat to the event stage in the cycle after
the handshake. The offset lookup leaves flops of the table and its answer leaves a flop of the
profile store, as described under Event pipeline. The lengths of the retry lists come from flops
of the profile store, so ``retry_offset`` and ``retry_lengths`` are registered at the driver.

.. list-table:: ``kyl_sched``
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Function
   * - ``now``, ``hard_eligible``, ``job_class``, ``job_deadline``, ``job_since``
     - in
     - as the job table
     - election fields
   * - ``soft_eligible``, ``job_abort_mark``
     - in
     - 128 each
     - soft-pool eligibility and abort marks
   * - ``class_weight``, ``aging_shift``, ``class_mask``
     - in
     - 4 × 8, 4, 8 × 4
     - current scheduling table
   * - ``soft_share``, ``credit_window``
     - in
     - 8 each
     - share credit parameters of the current scheduling table
   * - ``core_enabled``, ``core_draining``
     - in
     - 8 each
     - ``CORE_ENABLE`` and the draining state of every core
   * - ``core_free``, ``core_load_start``
     - in
     - 6 each
     - hard core status and load starts
   * - ``ctx_state``, ``ctx_job``, ``ctx_host``
     - in
     - ``ctx_state_e``, 7, 1, each [2][2]
     - context status of the soft cores
   * - ``iteration_done``, ``iteration_host``
     - in
     - 2 each
     - iteration ends of the soft cores
   * - ``llr_pending``
     - in
     - [2][2]
     - ``pending`` of the LLR generator
   * - ``hard_dispatch_valid``, ``hard_dispatch_job``, ``hard_dispatch_core``
     - out
     - 1, 7, 3
     - hard dispatch
   * - ``soft_dispatch_valid``, ``soft_dispatch_job``, ``soft_dispatch_core``,
       ``soft_dispatch_ctx``
     - out
     - 1, 7, 1, 1
     - soft dispatch
   * - ``switch_valid``, ``switch_ctx``, ``yield_valid``, ``yield_ctx``
     - out
     - 2 each
     - control of the soft cores
   * - ``cancel_req_valid``, ``cancel_req_core``, ``cancel_req_ctx``
     - out
     - 1 each
     - cancel request to the LLR generator
   * - ``dispatch_pending``
     - out
     - 8
     - a dispatch not yet seen at its loader, generator or core

Every port is synchronous to ``clk``, and ``rst_n`` is the asynchronous reset of both modules.

Job states
----------

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Left by
   * - free
     - the id is not live
     - a submission that is not a duplicate
   * - queued
     - the read of the current step, or the job's rejection, waits in the read queue
     - the read event
   * - reading
     - a read request is out and ``read_done`` has not been taken
     - the read-done event
   * - ready
     - the read is in and the job waits for a hard decode (``hard_eligible``)
     - a hard dispatch, or an abort
   * - core
     - a hard core holds the step, from its dispatch to its failed result or ``out_done``
     - the result or out-done event
   * - soft-ready
     - the job waits for a soft decode and is on no core (``soft_eligible``)
     - a soft dispatch, or an abort
   * - soft
     - the soft pool holds the job, from its soft dispatch to its failed result, its return or
       ``out_done``
     - the result, return or out-done event
   * - aborting
     - the job was aborted while ready or soft-ready and its completion waits in the abort queue
     - the abort event
   * - done
     - the completion record waits in the completion queue of the table
     - ``kyl_cpl`` taking the record

A job is live in every state except free. The state changes to queued in the cycle after the
submission is taken, to core or soft in the cycle after the dispatch, and to free in the cycle after
the record is taken. A job that is loading into a soft context, loaded, running or suspended there
is in the soft state, so it is never soft-eligible while a context holds it. The soft state is left
only through an event of the core or generator that holds the job. Assertions check that a job is
placed in at most one soft context at a time, and that no soft result, return or soft output
arrives for a job that is soft-ready.

Payload
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Written by
   * - tag, class, profile, LLR map, retry list, buffer address bits 63:6, die, page, iteration
       budget
     - the submission
   * - binding (profile bank and generation, LLR bank, retry bank), rejected flag, retry list
       length
     - the submission
   * - step
     - the submission, and a failed soft decode or soft miscorrection that moves the job on
   * - slot count and slots
     - the read-done event, and the read event of the soft attempt, which clears them
   * - decoder, iterations, syndrome weight, correction counts, miscorrections
     - the result and out-done events
   * - timestamp
     - the read-done, dispatch, result, return and out-done events

The wait and execution totals are held in the totals RAM, which every event that writes the payload
also writes, one cycle later.

The retry list length is taken once at admission, from the bound retry bank. Later steps use the
stored length, and a re-read looks up its offset in the bound bank when its read event issues. Both
are stable because the bank keeps a nonzero reference count while the job is live.

Event pipeline
--------------

Stage 0 takes one event and reads its payload entry and totals. A submission takes the stage in
its cycle, so ``sub_ready`` is high out of reset. A duplicate also holds the stage for that cycle
and issues nothing, which keeps the duplicate check off the path from the submission port to the
event queues. In any other cycle the sources below are served in rotation.

.. list-table::
   :header-rows: 1

   * - Source
     - Event
     - Queues that must have room
   * - hard dispatch queue (8 entries)
     - hard dispatch
     - launch queue
   * - soft dispatch queue (4 entries)
     - soft dispatch
     - soft launch queue
   * - abort queue (128 entries)
     - abort of a ready or soft-ready job
     - completion queue
   * - read queue (128 entries)
     - read of a step, or completion of a job that never reads
     - completion, read request and release queues
   * - input register of ``read_done``
     - read done
     - completion queue
   * - input register of ``out_done``
     - out done
     - completion queue
   * - input register of ``llr_return``
     - return
     - completion queue
   * - input registers of ``soft_result`` of soft core 0 and 1
     - failed soft decode
     - completion queue
   * - input registers of ``soft_return`` of soft core 0 and 1
     - return
     - completion queue
   * - input registers of ``hard_result`` of hard core 0 to 5
     - failed hard decode
     - completion queue

An event issues only if each output queue it may fill has a free entry for it after the events
already in stages 1 and 2. The completion, read request and soft launch queues hold 4 entries, the
launch queue 8 and the release queue 2. The hard dispatch queue never fills, because a core has at
most one dispatch waiting for its load start, and the soft dispatch queue never fills, because the
scheduler dispatches only to a free context and there are four. The abort and read queues never
fill, because a job waits in at most one of them.

Stage 1 decides the outcome from the event and the entry. For a submission it selects the length
of the retry list in the bound bank from ``retry_lengths`` and checks the start step against it. It
computes the packet length from the profile header of the bound bank, and forms the low 16 bits of
the event time less the timestamp and of that difference less the event's suspended cycles, each
with its borrow. Stage 2 forms the high 16 bits of both differences and adds the low halves of the
wait and execution parts to the totals. It also writes the entry back to the payload RAM, updates
the job state and pushes the read request, launch or release.

A job whose read-done event is taken into its input register in cycle r is in stage 0 in cycle
r + 1 at the earliest, and its eligibility bit is high from the cycle after its stage 2, r + 4.
``read_done_valid`` comes 4 cycles after the last beat of the read (Kyllini-LDPC slots, ingest and
sense buffer, section Read completion), so a job becomes eligible 8 cycles after that beat when its
event meets no other. Read-done events issue in the order in which their reads ended. From the cycle
in which a read-done event could first stand in stage 0 (5 cycles after the last beat) to the cycle
in which it issues, every cycle is one of the following:

* a cycle in which stage 0 takes another event,
* a cycle in which an earlier read-done event issues, or the cycle after it, in which the next
  read-done event moves to the head of the input register,
* a cycle in which a submission or a duplicate holds stage 0,
* a cycle without room in the completion queue.

The rotation grants every other source at most once between two grants of the read-done source. A
cycle without completion-queue room can restart the rotation at the dispatch sources, so the
sources below the read-done source (hard dispatch, soft dispatch, abort and read queue) may be
served once more after each such cycle. With the completion ring disabled, every cycle without
room either passes a record to ``kyl_cpl`` or finds the head of the completion port offered, so in
a span of cycles the number of such cycles is at most the records offered on the port in that
span, the records that reach the port within 17 cycles after it, and the cycles in which the port
was not ready, plus 16 when the port was not ready in the span or the 17 cycles after it. These
rules bound a job's eligibility from the port events around its read, and the scheduler tests
apply that bound.

A read looks up the offset of its step in the bound bank. The lookup flops are loaded in stage 0
with the lookup of the head of the read queue, so the lookup of a read is sent during its stage 1,
and the profile store answers from a flop during stage 2, where the offset enters the read request.
The payload of the read arrives only in stage 1, so every entry of the read queue carries the lookup
of its job's next read (bound retry bank, retry list and the step less one), which the event that
queues the job forms in its stage 2.

Stage 3 adds the high halves, saturates both totals, writes them to the totals RAM and places them
in the completion record, which enters the completion queue from there. The completion queue counts
that record with the events of stages 1 and 2 when it decides whether an event may issue. The time
arithmetic is split in halves because a 32-bit carry chain does not fit the cycle behind a RAM read
or in front of a RAM write.

The reads of stage 0 and the writes of stages 2 and 3 share no port, so both RAMs serve one event per
cycle with no stall. A read in the cycle of a write to the same address returns the old word, so an
event must not issue while an earlier event of the same job is in stage 1 or 2. This cannot happen,
because each event of a job answers an output of the previous one that has passed through a
registered queue. An assertion checks it.

An event may issue while the previous event of its job is in stage 3. The read queue does so when a
job's read follows its admission or a failed soft decode in the next cycle. Its read of the totals
RAM would meet the write of the same word, which the register files leave undefined, so the event
skips that read and stage 1 takes the totals from a register that holds the last totals write. This
forwarding rule needs no stall, so every cycle seen at the ports is the same as with the totals
written in stage 2. Assertions check that stage 1 sees the totals of the job's last write, and that
every total written equals the saturated sum of the previous total and the event's part, computed
in full 32-bit arithmetic.

Soft launch
-----------

The soft dispatch event pushes a ``kyl_soft_launch_t`` into the soft launch queue, which offers it
on ``soft_launch_valid``. Its fields are taken from the payload.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``job``, ``core``, ``ctx``
     - the job and the context of the dispatch
   * - ``host``
     - the job's class is host
   * - ``three_sense``
     - the step is 16
   * - ``slots``
     - the job's slots, sense index k in entry k; entries 1 and 2 are zero for a one-sense decode
   * - ``profile``, ``bank``, ``gen``
     - the profile and its bound bank and generation
   * - ``llr_bank``, ``llr_map``
     - the bound LLR-map bank and the job's map
   * - ``step``, ``iter_budget``, ``buf_addr``
     - from the payload

Ladder
------

.. list-table::
   :header-rows: 1

   * - Event
     - Condition
     - Outcome
   * - submission
     - any
     - binds, checks the descriptor, stores the entry, queues the job
   * - read
     - rejected
     - completion, status rejected
   * - read
     - step 16
     - the job's slot released if it holds one, three-sense read request, state reading
   * - read
     - otherwise
     - read request, state reading
   * - read done
     - read error
     - completion, status read error
   * - read done
     - step 16
     - state soft-ready
   * - read done
     - otherwise
     - state ready
   * - hard or soft dispatch
     - any
     - launch to the hard loader or the LLR generator, wait total updated
   * - failed hard decode
     - any
     - state soft-ready, for a one-sense soft decode of the same read
   * - failed soft decode
     - step below n
     - step + 1, queued for its re-read
   * - failed soft decode
     - step n
     - step 16, queued for the soft attempt
   * - failed soft decode
     - step 16
     - completion, status uncorrectable, with the decode's syndrome weight
   * - return
     - any
     - state soft-ready
   * - out done
     - DMA error
     - miscorrection counted if the CRC is bad, then completion, status DMA error
   * - out done
     - CRC good
     - completion, status ok
   * - out done
     - CRC bad
     - miscorrection counted, then as a failed decode of the same decoder with syndrome weight 0
   * - abort
     - any
     - completion, status aborted

Here n is the retry list length, stored at admission. The read request of step 0 has
``transfer_only`` set and offset 0. A request at step s of 1 to 15 carries offset
``offsets[s − 1]`` of the bound retry bank, and it has ``holds_slot`` set once the job has a slot.
The request of step 16 has ``three_sense`` set, offset 0 and no slot. Recovery gathers three slots
for it and returns them in sense order in ``read_done``. The read-done event stores
``read_done.slot_count`` as the job's slot count. It is below 3 only for a soft attempt whose
gathering an abort or a failed packet cut short (1 or 2), a read dropped by an abort before it had
a slot (0) or a re-read dropped by an abort (1, its slot), and such a job completes at the
read-done event.

The final step of a record is the step at which the job ended, which is the start step for a job
that never read. ``decoder``, ``iterations`` and ``syndrome_weight`` follow the decode that
ended the job. A failed decode clears the correction counts, because the core sends no data for it.

Admission and completion
------------------------

A submission whose id is live is dropped. ``evt_dup`` pulses with ``dup_job`` in the next cycle.
Any other submission binds to the current profile bank and generation, LLR bank and retry bank of
its cycle. Its descriptor is checked in the next cycle, in stage 1. For a job that passes,
``ref_inc`` names the profile and binding in that cycle. For a job that fails, ``evt_rejected``
pulses instead, and the job holds no references. The absolute deadline is the submission cycle plus
``deadline``.

The record is built in stage 2 and, after stage 3, waits in the completion queue of the table. In
the cycle that ``kyl_cpl`` takes it, the state returns to free and ``ref_dec`` names the profile and
binding unless the job was rejected. In the next cycle ``slot_release`` names the job's slots if it
holds any, because the release is registered before it leaves the table.

The read event of the soft attempt pushes the job's slot into the release queue before the read
request leaves, and the queue gives it to ``slot_release`` in a cycle in which no record is taken,
because a record's release has the port first. The release and the three-sense request can reach
recovery in either order. Recovery frees the slot without waiting for the request, and the gathering
request takes it as soon as it is free.

The counter events ``evt_completion`` and ``evt_uncorrectable`` pulse in the cycle after a record is
taken. ``evt_hard_decode`` pulses for the dispatched core in the cycle after the dispatch, and
``evt_hard_fail`` and ``evt_miscorrection`` in the cycle after stage 2 of their event. A
miscorrection is counted for a bad CRC after a hard or a soft decode.

Time accounting
---------------

``now`` counts cycles from 0 after reset and wraps at 2^32. The totals use one timestamp per job,
which is also ``job_since`` while the job is eligible. A job waits from the moment it becomes
eligible for either pool, and executes from a dispatch to the first offer of the event that ends it
there.

.. list-table::
   :header-rows: 1

   * - Event
     - Wait total
     - Execution total
     - Timestamp
   * - read done, not failed
     -
     -
     - ``read_done.ready_at``
   * - hard or soft dispatch
     - + dispatch cycle − timestamp
     -
     - dispatch cycle
   * - failed decode, return or out done
     - + ``suspended``
     - + offer cycle − timestamp − ``suspended``
     - offer cycle
   * - abort of a ready or soft-ready job
     - + abort cycle − timestamp
     -
     -

``ready_at`` is the cycle in which recovery saw the read's last packet end, so the cycles that the
read's completion spends queued in recovery, in the input register and in the event pipeline count
as wait. The offer cycle is the cycle before the one in which the event first stands at the head of
its input register. That is the cycle of the handshake on the port, and so the first cycle in
which the source offered the event, unless the input register still held an earlier event of the
same source. A register per event source holds the offer cycle while the event waits for the event
stage, so that wait is not charged to execution. The input register of ``out_done`` takes an event
only while the completion queue has room, so the cycles in which a finished output waits at the
write master for that room count as execution. A failed decode
leaves the job soft-ready with the offer cycle as its timestamp, so the cycles up to the soft
dispatch count as wait, and a returned job does the same. ``suspended`` is the number of cycles the
job spent suspended in its soft context, which the core reports with every result, return and
output, and which is zero for a hard decode and for a return of the LLR generator. The execution
part is taken as zero if ``suspended`` exceeds it. Both totals saturate at 2^32 − 1 and are stored
saturated.

A hard or soft dispatch carries its cycle through the dispatch queue to its event. An abort of a
ready or soft-ready job writes the abort cycle to ``job_since`` at once, also when a dispatch of the
same cycle stands, since the two cycles are the same. A dispatch that stands in the cycle after the
abort carries its own cycle, and the field is not read again before the job completes. Nothing else writes the field while the job
is aborting, so the abort event takes its cycle from ``job_since`` at the head of the abort queue.
No event looks up ``job_since`` in stage 1, and a dispatch leaves the field as it was.

Abort
-----

``abort_ack`` is high in every cycle in which ``abort_valid`` is high. ``abort_refused`` is high
when the id is not live. A live job is marked, and the mark is exported on ``job_abort_mark``. If
the job is ready or soft-ready and not dispatched in that cycle, it leaves that state at once, so
its eligibility bit is low from the next cycle, and its completion waits one cycle in a register.

The scheduler picks from the eligibility of the current cycle and registers its dispatch, so a
dispatch reaches the table exactly one cycle after the eligibility it was picked from. An abort in
cycle a can therefore still meet a dispatch of the job in cycle a + 1. Such a dispatch stands: the
job goes to its core or context with the mark set, the register is cleared and the job completes at
the end of that decode, or at its return. When no dispatch of the job arrives in cycle a + 1, the
register pushes the job into the abort queue at the end of that cycle. Assertions check that no job
is dispatched once its abort has been queued and that every job completes once.

For any other live job, and for a job whose dispatch stands, the mark is read at the next step
boundary: the read event, the read-done event, or the
result, return or out-done event. There the job completes with status aborted, unless its status
was already decided (rejected, uncorrectable, read error, DMA error or ok). The scheduler yields or
cancels a soft context that holds a marked job, so the job reaches its boundary without finishing
its decode.

Meetings
--------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Resolution
   * - submission and any event
     - the submission takes stage 0 and the event waits
   * - submission and the record of the same id taken
     - the submission is a duplicate
   * - submission and abort of the same id
     - the abort is refused
   * - abort and a hard or soft dispatch of the same job, in that cycle or the next
     - the dispatch stands and the job completes at the end of its decode, or at its return
   * - abort and the stage-2 write of the same job
     - the abort counts at that boundary
   * - abort and the record of the same job taken
     - the abort is acknowledged and has no effect
   * - commit and submission
     - the submission binds to the banks current before the commit

Scheduler
---------

The scheduler runs two elections every cycle, one over ``hard_eligible`` for the hard pool and one
over ``soft_eligible`` for the soft pool, each in its own ``kyl_sched_elect``. Each class has its
own tournament tree over the 128 entries, two levels per pipeline stage, so a winner leaves the
tree four cycles after the eligibility it was elected from. A job whose dispatch is still in the
scheduler's output register is taken out of the trees' inputs, so the trees see a dispatched job
leave in the cycle after its pick, one cycle before its eligibility bit falls. A stage compares all six pairs of each
group of four entries at once and selects once, which gives the same winner as two levels in
series. Each select is built once for every eight bits of the candidate that it moves, so that no
select drives more than about 16 loads. The host tree prefers the earlier deadline as a signed
32-bit difference, then the earlier ``since``, then the lower id. The background trees prefer the
earlier ``since``, then the lower id. A background winner then gets its key, (``class_weight`` <<
``aging_shift``) + (``now`` − ``since``) saturating at 2^32 − 1, in stage 5, and the three
background winners are ordered by key, then lower id, in stage 6. The weight term is registered in
stage 3 and added to ``now`` in stage 4, so it comes from the scheduling table of two cycles before.
Stage 5 keeps a key above 2^32 − 1 as its low 32 bits and a flag, and stage 6 orders it as 2^32 − 1.

The pick is made from the current eligibility and registered, and the dispatch reaches the job
table in the next cycle. A winner that is no longer eligible, whose id now holds a job of another
class, or whose dispatch is in the output register, is dropped. Each pool makes at most one
dispatch per cycle, and the hard and soft dispatch of one cycle never name the same job, because
the job table makes a job eligible for one pool at a time.

The election latency is counted from the later of the cycle in which the job's eligibility bit
rises and the cycle in which the core or context becomes free, to the cycle in which the dispatch
is seen at the job table, with no other dispatch of the pool in between.

.. list-table::
   :header-rows: 1

   * - Election
     - Cycles to the dispatch at the job table
     - Cycles after a dispatch in which the pool may make none
   * - hard pool, host job
     - 5
     - 4
   * - hard pool, background job
     - 7
     - 6
   * - soft pool, idle core
     - 7
     - 6

The bound of the second column holds when the pool has made no dispatch in the number of cycles
of the third column before, because the stale winners of a dispatch leave the trees first.

Hard pool
~~~~~~~~~

A core may take a job when ``core_free`` and ``core_enabled`` are high and it has no dispatch of
its own in flight. The dispatch reaches the core's status through the job table, the loader and the
core's registers several cycles after the pick, so the scheduler marks the core as taken in its own
flops from the pick until the core shows the load. The lowest such core that has a choice is dispatched. A core whose mask allows
host work takes the host winner while any host job is ready, and nothing if that winner was
dropped. Any other core takes the allowed background winner that comes first by key. Whether a host
job is ready is the OR of ``hard_eligible`` over the host jobs of that cycle, so a stale winner can
never hide waiting host work.

A core is pending from its pick to its ``core_load_start``, and ``dispatch_pending`` shows it from
the cycle in which the dispatch reaches the job table. The load start comes a cycle after the
load's first beat, when ``core_free`` already counts the buffer being loaded, so the core can be
picked again from the next cycle. A load of several beats holds ``core_free`` low until its last
beat, and a load of one beat leaves it high when the other buffer is free.

Stale winners cost cycles but not throughput. After a pick the trees may offer the same job for up
to six more cycles, and it is dropped each time, but one loader serves all hard cores at about 76
cycles per codeword.

The registered dispatch adds one cycle between a free core and its next load, and no other. A core
is still picked in the cycle in which ``core_free`` rises and is pending until its
``core_load_start`` as in release 1.0, so with the loader idle a load starts 11 cycles after
``core_free`` rises where it started after 10.

One register on ``core_free`` or ``llr_pending`` at the scheduler's inputs is covered by the marks.
A load of several beats holds ``core_free`` low from the cycle of its ``core_load_start``, so a copy
one cycle late is low in the first cycle in which the core is no longer pending, and after a load of
one beat the copy shows the other buffer. A soft record is dropped only once a copy of ``pending``
shows the job, and that copy stays high until the context has left the free state. If
``core_free`` came two cycles after ``core_load_start``, the pending state would have to be held one
cycle longer.

The hard-pool throughput test fell from 43.9 user bytes per cycle on the RTL of commit ``e636d53``
to 39.1 on this RTL because of its last job, not because of the pool. The test draws the deadline of
a refilled job from the testbench's random stream when a job completes, so completions that move by
a cycle give the later pages other deadlines. On this RTL the refill of id 48, whose page fails its
hard decode, drew a deadline of 93,588 where release 1.0 drew 32,181. It waited 3,710 cycles behind
host jobs of earlier deadline and then decoded on a soft core for about 2,900 cycles after every
other job had completed, which stretches the span from the first to the last completion from 18,555
to 20,854 cycles. The 195th completion came 331 cycles earlier than on release 1.0, and the loader
stood idle with hard work eligible for 3,090 cycles against 3,421. Runs of both RTLs with the
deadlines drawn per page gave 39.2 and 39.6 user bytes per cycle, and seeds 811, 812 and 813 gave
39.7, 37.9 and 44.4 on this RTL against 39.1, 37.6 and 44.2.

Soft pool
~~~~~~~~~

The soft pool follows the rules of Kyllini-LDPC soft pool, sections Contexts, Share credit,
Placement and Drains. The soft dispatch names the job, the core and the free context that it takes.
It is picked in the cycle in which the winner leaves the trees and reaches the job table in the
next cycle. The record of a dispatch is made at the pick, and the context counts as taken from
then on. A winner is also dropped while the scheduler still holds the record of its dispatch, and
such a job is taken out of the trees' inputs, so a job is never dispatched twice even though
``soft_eligible`` falls two cycles after the pick. The host and background waiting flags are the OR of
``soft_eligible`` over the jobs of each kind without such a record, so a stale winner never lets
background work past a waiting host job while the credit is not positive.

The switch, yield and cancel requests are registered and answer the state of the cycle before. A
request that is repeated, or that reaches a context that has already left, is harmless to the cores
and the generator. A new job cannot reach a context in the cycle after its request, because the
job table and the generator take several cycles from a dispatch to the first load beat.

Every soft dispatch must be answered by a launch to the generator. The scheduler holds the record
of a dispatch until the generator's ``pending`` or the core shows it, so a dispatch that the job
table dropped would keep its context taken for good.

Cross-page parity
-----------------

The job table's part of cross-page parity is specified here and not yet built into ``kyl_top``.
The rules are those of the interface document, section Cross-page parity. This section gives where
the table keeps the state and when it acts.

.. list-table::
   :header-rows: 1

   * - State
     - Held in
     - Changed by
   * - ``par_role``, ``par_acc``, ``par_even``, ``read_lost``, bound weight (4 bits)
     - payload
     - the submission
   * - open flag of each accumulator
     - flops, closed at reset
     - an accepted open or close, at the end of its check cycle
   * - live members of each accumulator (8 bits) and live combine (1 bit)
     - flops, 0 at reset
     - raised at the end of the check cycle (stage 1) of an admitted member or combine, lowered
       at the end of the cycle after its record is taken

Stage 1 of a submission applies the parity checks beside the existing ones. It reads the open
flags and live counts of its own cycle, and the fresh flag, word count and counts that
``kyl_parity`` drives from its flops. The word count of a combine is compared with ``beats_of`` of
the profile header of the current bank. The bound weight is 0 when the lost count is above 0, and
otherwise the weight for min(failed, 3) failed members of the job's map in the current LLR bank,
which the table reads from the profile store's ``llr_map``. A combine's step is set to 16.

``par_req_valid`` with ``par_req_acc`` and ``par_req_close`` is a one-cycle request from the
register slave, answered in the same cycle on ``par_req_ack`` and ``par_req_refused`` as an abort is.
It is refused while the live counts of the accumulator are not zero, or while a submission that
names the accumulator as member or combine is in stage 1. An accepted open also drives
``open_valid`` and ``open_acc`` to ``kyl_parity`` from a flop in the next cycle.

.. list-table::
   :header-rows: 1

   * - Event
     - Condition
     - Outcome with the feature
   * - read
     - combine with ``read_lost`` set
     - no read request and no slot; state soft-ready, with the read event's cycle as timestamp
   * - read
     - combine with ``read_lost`` clear
     - as the read of step 16
   * - out done
     - ``failed`` set (the streamed failed decode of step 16 of a member)
     - as a failed soft decode of step 16: completion, status uncorrectable, with the syndrome
       weight of ``out_done``
   * - record taken
     - member, not rejected
     - ``free_valid``, ``free_job`` and ``free_acc`` to ``kyl_parity`` from a flop in the next
       cycle

The soft launch of a combine carries ``par_acc``, ``read_lost`` and the bound weight, and every hard
and soft launch carries ``par_role``, ``par_acc`` and ``par_even`` for the stream header. A combine's
record takes ``par_added``, ``par_failed`` and ``par_lost`` from ``kyl_parity`` when it is built in
stage 2. The member's result waits for nothing in the table, because its ``out_done`` passes the
write master only after ``kyl_parity`` has forwarded the stream's check.

Limits
------

Deadlines and ``since`` times are compared as signed 32-bit differences, so the order is exact for
jobs that are eligible for less than 2^31 cycles. Within a background class the tree orders by
``since``, which is the key order until keys saturate. Saturated keys therefore tie by age rather
than by id.
