Kyllini-LDPC slots, ingest and sense buffer
===========================================

Sense data reaches the decoders through 64 slots of the sense buffer. ``kyl_recovery`` reserves the
slots of each read and issues its sense requests, ``kyl_ingest`` checks every beat against the open
request of its slot and writes accepted beats into ``kyl_sense_buf``, and the hard loader, the LLR
generator and the post-decode check read the slots back. This section fixes the microarchitecture of
the three units. The rules that firmware and the sequencers see are in the interface document
(Sense requests and ingest) and the allocation rules in the algorithms document (Slots).

Slot states
-----------

Every slot is in one of four states, kept in flops in ``kyl_recovery_alloc``.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Left by
   * - free
     - in the free bitmap and counted in ``SLOT_STATUS`` free slots
     - a grant, which arms it
   * - armed
     - held by a job, one packet requested and not yet ended
     - the end of the packet
   * - held
     - held by a job, no packet outstanding
     - a release, or a re-read that arms it again
   * - release pending
     - released while its packet was still outstanding
     - the end of the packet, which frees it

A slot granted to a background job is counted in ``SLOT_STATUS`` background slots from its grant to
the cycle it becomes free again, whatever its state in between. A slot is never free while a packet
into it is outstanding.

Each slot also has a 4-bit sequence number. It increments every time the slot is armed, by a grant
or by a re-read, and the new value goes into both the arm message to ingest and the sense request.
The first packet after reset carries sequence number 1. The allocator keeps the number that the
slot's next arm will carry, so no adder follows the choice of the slot.

Allocator
---------

A read request (``kyl_read_req_t``) is always accepted in the cycle it is offered, and joins one of
four queues in order of arrival. ``read_req_ready`` is a flop that is high in every cycle out of
reset.

.. list-table::
   :header-rows: 1

   * - Queue
     - Takes
     - Depth
   * - re-read
     - requests with ``holds_slot``, which arm the job's own slot
     - 64
   * - gather
     - ``three_sense`` requests, host and background together, at most one entry per job and
       class
     - 256
   * - host
     - single-slot host requests, at most one entry per job
     - 128
   * - background
     - single-slot requests of the other three classes, at most one entry per job
     - 128

A job has at most one read outstanding, and a dropped read leaves an entry that the job's next read
of the same queue and class takes over (Aborts and failed packets). The re-read queue holds at most
one entry per slot, because a re-read holds its job's slot and no slot is granted while the re-read
queue holds an entry. No queue can therefore overflow. The head of the gather queue is the
gathering request.

Every cycle at most one packet is issued, chosen in this order:

#. the head of the re-read queue, and nothing else while that queue holds an entry;
#. the gathering request, when a slot is free and it is a host request or B < Q;
#. the head of the host queue, when a slot is free and either the gather queue is empty or its head
   is a background request with B ≥ Q;
#. the head of the background queue, under the same condition, when the host queue is empty and
   B < Q.

Here B is the background slot count and Q is ``SLOT_QUOTA``. A granted slot is the lowest numbered
free slot, found by a two-level priority encoder over the free bitmap. The gathering request takes
one slot per cycle and sense indices 0, 1 and 2 in that order, and leaves its queue with the third.
Each of its three packets is requested as soon as its slot is granted.

Nothing is issued while the sense request FIFO (``sense_req_fifo_depth`` entries, 8 in the shipped
build) together with the packet in the issue stage would fill it. Back-pressure on the sense request
port therefore stops new grants only. Releases, packet ends and read completions go on.

A grant in cycle t reads the request's fields from a payload memory indexed by job, sends the arm
to ingest and pushes the sense request in cycle t + 1. The request is offered on ``sreq_valid`` from
cycle t + 2. Ingest takes the arm into its input register in cycle t + 2, so the slot is open from
cycle t + 3, before any beat of the packet can reach the check stage. A read request accepted in
cycle t can be granted in cycle t + 1 at the earliest, or
in cycle t + 2 for a gathering request.

Aborts and failed packets
-------------------------

The abort mark of a job (``job_abort_mark``) reaches the allocator in the cycle after the job table
takes the abort, and the allocator registers it before any grant depends on it. With the abort
taken in cycle a, a grant in cycle a or a + 1 still requests its packet, and no read of the job is
issued from cycle a + 2.

A read waits while it has requested no packet: a re-read in the re-read queue, a single-slot read
in its queue, and a three-sense read in the gather queue until its first slot is granted. The
allocator keeps a waiting bit per job for each queue, set when the read joins the queue and cleared
when it is issued or dropped. A flop per job is set in the cycle after one in which the job's mark
is set and its read waits or joins its queue, and a head whose flop is set is not issued. A pick
register takes the lowest job whose flop is set, other than the job it drops in that cycle, in
every cycle in which it is empty or drops its job. The read of the job it holds is dropped in the
first cycle without a packet end or the cancel of a gathering request, so reads are dropped one per
cycle and each once. With the abort taken in cycle a, a read that waits in cycle a + 1 is therefore
dropped in the first cycle from a + 3 in which no packet ends, no gathering request is cancelled
and no other waiting read is dropped, and a read that joins its queue in a later cycle i in the
first such cycle from i + 2. A dropped read requests nothing, and its read ends in the cycle of the
drop, with the slot its job holds for a re-read and with no slot otherwise.

A dropped read leaves its entry in the queue. An entry whose read no longer waits leaves the queue
when it reaches the head, in one cycle in which that queue issues nothing. When the job's next read
joins a queue that still holds an entry of the job, with the same class in the gather queue, the
read takes over that entry and its place in the queue, so a queue holds at most one entry per job
and class. This holds also in the cycle in which the entry is at the head and would leave. An entry
taken over at the head of the gather queue waits a cycle as a new head does. A read of the other
queue or class joins its queue at the end, and the old entry leaves without a grant. The re-read
queue needs no take-over, because no slot is granted while it holds an entry. A head whose read is
dropped, or waits for its drop, holds back the grants after it in the order above as a waiting head
would, so the background queue, which is granted only while the host queue is empty, waits while
the host queue holds any entry.

The allocator samples the mark of the gathering request's job in every cycle, and a new head of the
gather queue takes no slot before its mark has been sampled once. A gathering request that holds
slots and whose job is marked takes no further slot and leaves its queue, in the first cycle without
a packet end, with the slots it already holds. Its read then completes once the packets it
requested have ended, or at once if none is outstanding, and ``read_done`` names those slots. The
job table completes the job and releases exactly those slots with its record.

A packet into a slot of the gathering request that ends with an error stops the request in the
cycle the packet ends. The request takes no slot in that cycle and leaves its queue with the slots
it holds, and its read ends at that packet (Read completion). A failed packet of any other read
leaves the gathering request as it is.

Read completion
---------------

At acceptance a read counts the packets it will request, one or three. Each ``kyl_slot_done_t`` from
ingest names its slot, the slot names the job that armed it last, and the job's count falls by one.
When it reaches zero the job is queued for ``read_done`` (a 128-entry FIFO and a skid register, in
order of completion), with ``ready_at`` set to the cycle in which the last packet ended, from which
the job's wait time counts. The FIFO holds one entry per job, because a job has one read at a time.

A read ends at its first packet that ends with an error, in the cycle that packet ends, with
``read_error`` set, whether or not its other packets have ended or been requested. Each packet of
the read that is still outstanding keeps its slot owned by the job until it ends, and its end
changes no read, so it cannot count for a later read of the same id. The job table completes the
job and names all its slots with the record, and each slot whose packet is still outstanding is
freed in the cycle after that packet ends (Release). A dropped read, and a gathering request that
leaves with an abort and has no packet outstanding, end in the cycle of that drop or cancel.

``read_done.slots`` holds the slot of sense index k in entry k, and ``read_done.slot_count`` the
number of slots the read holds. For a single read the count is 1 and entries 1 and 2 are zero. A
gathering request cut short by an abort or a failed packet has a count of 1 or 2, a dropped
single-slot or three-sense read a count of 0, and a dropped re-read a count of 1. Unused entries are
zero. The last beat of the packet that ends a read
in cycle t gives ``read_done_valid`` in cycle t + 4 when the port is free, and a read that ends
without a packet end in cycle d gives it in cycle d + 2.

Release
-------

``slot_release`` names one to three slots in a cycle (``count`` and ``slots``). A named slot that
has no packet outstanding, or whose packet ends in that same cycle, is free from the next cycle. A
named slot whose packet is still outstanding becomes release pending and is freed in the cycle after
its packet ends. The end of that packet counts for its read as any packet end does, unless the
read has already ended at a failed packet. The job table must name only slots that its job holds,
each once.

In ``kyl_top`` the job table names a slot only after the read that armed it is done. Only a read
that ended at a failed packet can leave packets outstanding, so only the slots of a job that
completes with status read error enter the release pending state. Two assertions of ``kyl_top``
check this in every top-level test: ``a_no_release_while_packet_outstanding``, that no slot is free
while a packet into it is outstanding, and ``a_outstanding_release_after_read_error``, that a slot
named while its packet is outstanding comes with the record of a job whose status is read error.
Both count a packet as outstanding from the arm of its slot, in the cycle its sense request is
queued and so before the request is accepted on the port, to the end of the packet.

Ingest
------

Ingest is a three-stage pipeline with one beat per stage.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - input
     - registers ``tdata``, ``tuser`` and ``tlast``
   * - check
     - compares the tag with the open request of every slot at once and updates the state of the
       slot that matches
   * - write
     - offers the accepted beat to sense-buffer port 0 and reports a packet end to recovery from a
       flop

The state of each slot is an open bit, the sequence number, epoch and sense index of the open
request, the expected beats, the beats accepted so far and a failure flag. An arm is taken into an
input register and, in the next cycle, opens the slot and clears the count and flag. A beat is
accepted when the slot is open and its sequence number, epoch
and sense index match the open request. It is written at word = beats accepted
before it. Every other beat is dropped and pulses ``evt_tag_drop``.

An accepted beat ends the packet as follows.

.. list-table::
   :header-rows: 1

   * - Beat
     - ``tlast``
     - Result
   * - before the last expected
     - 0
     - packet continues
   * - before the last expected
     - 1
     - short: ends with an error
   * - last expected
     - 1
     - ends, with an error if ``read_fail`` was set on any of its beats
   * - last expected
     - 0
     - long: ends with an error at once, so later beats of the packet are dropped by their tag

A beat with ``read_fail`` set is still written. Every packet end gives one ``kyl_slot_done_t`` and
every packet that ends with an error also pulses ``evt_read_error``.

``s_axis_tready`` is low in reset and otherwise low only in a cycle where the write stage holds a
beat that port 0 refuses. The packet end is reported in the first cycle of its write, so a refused
write would not report it twice. Port 0 has priority in every bank, so this never happens in the
shipped build, and an assertion checks it. The epoch of the open request is the one recovery put
into the sense request, so a write of ``EPOCH`` while packets are outstanding does not drop them.

Sense buffer
------------

Word w of slot s has the address a = 76 · s + w. Its bank is a mod 8 (the low three bits of a) and
its row in the bank is a / 8 (the bits above), so no divider is needed. Each bank is a one-port
``kyl_ram_1p`` of 608 words of 512 bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Requester
     - Access
   * - 0
     - ingest
     - writes, first in every bank
   * - 1
     - hard loader
     - reads
   * - 2
     - LLR generator
     - reads
   * - 3
     - post-decode check
     - reads

Each bank serves one request per cycle. Port 0 takes its bank whenever it asks. Ports 1 to 3 that
ask for the same bank are served in rotation, and the pointer of a bank moves past the port it has
served. Every request enters a register of the sense buffer, and the read ports queue theirs, so a
read's data is on ``rsp_data`` with ``rsp_valid`` three cycles after the request is taken, one cycle
later for every cycle that it waits for its bank, and the responses of each port come in request
order. Only port 0 may write. Kyllini-LDPC units, section Recovery, ingest and sense buffer, gives
the port timing.

A reader streaming a slot walks the banks in turn, so two readers that meet on a bank separate
after one lost cycle, and a write from ingest costs a reader at most one cycle per beat.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - a re-read and a grant both ready
     - the re-read is issued, the grant waits a cycle
   * - a release and a grant in the same cycle
     - the grant chooses among slots free at the start of the cycle, and the released slot can be
       granted from the next cycle
   * - a release and the end of that slot's packet in the same cycle
     - the slot is free from the next cycle
   * - ``SLOT_QUOTA`` written below the background count
     - no slot is taken back, and background grants wait until B < Q
   * - a background gathering request held back by the quota
     - host single-slot grants continue, background single-slot grants wait
   * - a host gathering request with no free slot
     - every single-slot grant waits, and each freed slot goes to the gathering request
   * - a marked gathering request and a packet end
     - the request leaves its queue in the next cycle without a packet end
   * - the drop of a waiting read and a packet end or the cancel of a gathering request
     - the read is dropped in the first cycle without either
   * - waiting reads of several marked jobs
     - at most one is dropped per cycle, and those whose flops are set in the same cycle are
       dropped lowest job first
   * - a dropped entry at the head and the job's next read joining the same queue, with the same
       class in the gather queue
     - the read takes over the entry, which stays at the head
   * - a failed packet of the gathering request and a free slot
     - no slot is granted to the request, which leaves with the slots it holds
   * - a failed packet of a gathering request whose job is marked
     - the read ends at the failed packet with ``read_error`` set
   * - the end of a packet whose read ended at a failed packet
     - the slot is freed or held as for any packet end, and no read changes
   * - an arm leaving ingest's input register and a beat checked for the same slot in the same
       cycle
     - the beat is checked against the state before the arm, so it is dropped
   * - the tail of a long packet after its slot was armed again
     - dropped, because its sequence number is the old one
   * - port 0 and a reader on the same bank
     - port 0 is served, the reader waits a cycle
