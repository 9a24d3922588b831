Kyllini-LDPC interface
======================

The block decodes the codewords that firmware submits as jobs, writes the corrected user data and
metadata to host memory and returns exactly one completion for every admitted job. All ports are
synchronous to ``clk`` (400 MHz). ``rst_n`` is an active-low asynchronous reset, which must be
released synchronously to ``clk`` outside the block. Field types are those of the package ``kyl_pkg``.
Algorithms referred to here are specified in the algorithms document.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Function
   * - ``clk``
     - in
     - 1
     - the block's only clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 slave control
   * - ``apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``apb_pwdata``, ``apb_prdata``
     - in, out
     - 32 each
     - APB4 data
   * - ``apb_pstrb``, ``apb_pprot``
     - in
     - 4, 3
     - accepted and ignored; every write is a whole word
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1 each
     - APB4 response
   * - ``sub_valid``, ``sub_ready``, ``sub_data``
     - in, out, in
     - ``kyl_sub_t``
     - submission port
   * - ``cpl_valid``, ``cpl_ready``, ``cpl_data``
     - out, in, out
     - ``kyl_cpl_t``
     - completion port
   * - ``sreq_valid``, ``sreq_ready``, ``sreq_data``
     - out, in, out
     - ``kyl_sense_req_t``
     - sense request port to the channel sequencers
   * - ``lvl_valid``, ``lvl_ready``, ``lvl_data``
     - out, in, out
     - ``kyl_level_update_t``
     - level-update port to the channel sequencers
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1 each
     - AXI4-Stream ingest
   * - ``s_axis_tdata``
     - in
     - 512
     - sense data, codeword bit 512·k + i in bit i of beat k
   * - ``s_axis_tuser``
     - in
     - ``kyl_beat_tag_t``
     - slot, sense index, sequence, epoch and read-failure flag of the beat
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a packet
   * - ``m_axi_aw*``
     - out/in
     - id 4, addr 64, len 8, size 3, burst 2, cache 4, prot 3
     - AXI4 write address channel
   * - ``m_axi_w*``
     - out/in
     - data 512, strb 64, last
     - AXI4 write data channel
   * - ``m_axi_b*``
     - in/out
     - id 4, resp 2
     - AXI4 write response channel
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

The top level ``kyl_top`` takes the submission, completion, sense request and level-update types as
type parameters (``sub_t``, ``cpl_t``, ``sreq_t``, ``lvl_t``) and one configuration parameter ``CFG`` of type ``kyl_cfg_t``. The
shipped build uses the package's types and ``KYL_CFG_DEFAULT``.

The block never issues read transactions, so it has no AXI read channels. Every AXI write uses
``awsize`` 6 (64 bytes), ``awburst`` INCR, ``awcache`` 0011 and ``awprot`` 000. ``m_axi_bready`` is
high in every cycle after reset.

Reset
-----

While ``rst_n`` is low every ready and valid output is low: no port accepts or offers a transfer.
Every job, slot, table, counter, register and bank is cleared. Firmware must reload the profiles,
LLR maps and retry lists after a reset and should write a new epoch before it submits work, so that
packets requested before the reset are dropped. The block accepts a transfer on any port, APB
included, in the first cycle after ``rst_n`` rises. Register reset values are given in the register
table. The scheduling table resets to the defaults listed under Scheduling table.

Submission
----------

A submission is one ``kyl_sub_t`` transfer. ``sub_ready`` is high whenever the block is out of
reset, so one job can be submitted every cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``job``
     - 7
     - job id, the table index; chosen by firmware
   * - ``job_class``
     - 2
     - 0 host read, 1 deep retry, 2 relocation, 3 scan
   * - ``tag``
     - 16
     - returned unchanged in the completion
   * - ``profile``
     - 2
     - code profile
   * - ``llr_map``
     - 3
     - LLR map of the soft steps
   * - ``retry_list``
     - 3
     - retry list of the re-read steps
   * - ``deadline``
     - 32
     - cycles from admission; the election key of host jobs
   * - ``buf_addr``
     - 64
     - host buffer of user data and metadata, 64-byte aligned
   * - ``die``, ``page``
     - 8, 24
     - NAND address, returned in every sense request
   * - ``track_group``
     - 8
     - tracking group of the page
   * - ``track_en``
     - 1
     - read-level tracking applies to the job
   * - ``read_shift``
     - 8
     - signed shift at which the first read was sensed
   * - ``start_step``
     - 5
     - first step of the ladder: 0 first read, 1 to 15 re-read, 16 soft attempt
   * - ``iter_budget``
     - 5
     - soft-decoder iterations, 1 to 30

Admission checks the descriptor in this order. A submission whose ``job`` is live (admitted and not
yet completed) is a protocol error: it is dropped, ``ERR_STATUS.DUP_ID`` is set, ``ERR_JOB`` records
the id, ``CNT_DUP_ID`` counts it, and no completion is made. Otherwise the job is rejected, and
completes at once with status rejected and no sense request, when any of these holds:

* the current bank of its profile is not valid;
* ``iter_budget`` is 0 or above 30;
* ``buf_addr`` bits 5:0 are not zero;
* ``start_step`` is above 16, or ``start_step`` is in 1 to 15 and above the length of its retry list
  in the current retry bank.

A rejected job holds its id until its completion enters the completion queue, exactly like any other
job. An admitted job binds to the current bank and generation of its profile, of the LLR-map table
and of the retry table, and raises the reference count of each. It also binds a level shift: the
shift of its tracking group when ``track_en`` is set, and 0 otherwise (see Read-level tracking).

Completion
----------

Every admitted job gets exactly one ``kyl_cpl_t``. The record enters the completion queue when the
job ends, and in that same cycle its id, slots and bank references are released. The id can
therefore be submitted again from the cycle after the completion is seen on ``cpl_valid`` and
``cpl_ready``, or in the ring, and such a submission is admitted normally.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``job``, ``tag``, ``job_class``
     - 7, 16, 2
     - from the submission
   * - ``status``
     - 4
     - 0 ok, 1 uncorrectable, 2 rejected, 3 read error, 4 DMA error, 5 aborted
   * - ``decoder``
     - 2
     - decoder of the last decode: 0 none, 1 hard, 2 soft
   * - ``final_step``
     - 5
     - ladder step of the last decode, or of the failed read
   * - ``iterations``
     - 5
     - sweeps or iterations of the last decode
   * - ``syndrome_weight``
     - 13
     - unsatisfied checks after the last decode; 0 on success
   * - ``corr_0to1``, ``corr_1to0``
     - 16 each
     - decided bits that differ from the sense-0 read bits, by direction, over all N bits
   * - ``miscorrections``
     - 4
     - zero-syndrome decodes of this job whose CRC failed, saturating
   * - ``wait_cycles``, ``exec_cycles``
     - 32 each
     - saturating totals, defined under Time accounting

Status ok means that the user data and metadata of the last step are in the host buffer and every
write of them has had an OKAY response. For any other status the buffer content is undefined.

``final_step`` is the start step as submitted for a rejected job (it may exceed 16), the step of the
failed read for a read error, and the step at which the job ended otherwise. ``decoder``,
``iterations`` and ``syndrome_weight`` describe the job's last decode, and are zero when it had
none; after a miscorrection the syndrome weight is zero. ``corr_0to1`` and ``corr_1to0`` are
defined for status ok only, and firmware ignores them otherwise.

A completion with status read error is made when a packet of the job's step is short, long, or
flagged as a read failure. The read ends at the first such packet, as a read ends at its last
packet, also while other packets of a soft attempt are outstanding or its slots are still being
gathered, and a soft attempt requests no further sensing once one of its packets has failed. A slot
into which a packet is still outstanding when the job completes stays reserved until that packet
ends, and is freed in the next cycle.
DMA error is made when any write of the step's data gets a SLVERR or
DECERR response, also when the CRC of that step failed. Uncorrectable is made when the last step of
the ladder fails, with the syndrome weight of its last decode. Aborted is made for a job aborted through the ``ABORT`` register.

Completion ring
~~~~~~~~~~~~~~~

With ``CTRL.RING_EN`` set, every record is also written to host memory at
``RING_BASE + 64 · (tail mod RING_SIZE)`` as one 64-byte AXI burst of one beat, and ``RING_TAIL``
advances when its B response is OKAY. Bytes 0 to 19 of the record hold ``kyl_cpl_t`` as a packed
little-endian integer (``job`` in the top bits of the 154-bit value), bytes 20 to 62 are zero and bit
7 of byte 63 is the phase bit, which starts at 1 and inverts each time the tail wraps to entry 0.
The ring is full when the entries written or in flight, counted from ``RING_HEAD``, equal
``RING_SIZE``. While it is full, the head of the completion queue waits, and so does the completion
port. The block takes every write response while it waits, so once firmware frees entries the
records go out again.

The head record of the queue is offered on the completion port and, with the ring enabled and not
stopped, issued as a ring write. It leaves the queue when both have taken it, in either order. Up to
four ring writes can be in flight, and ``RING_TAIL`` advances in order as their responses return
OKAY or EXOKAY. The ring sees each response in the cycle after its handshake on the B channel. A
ring write is in flight from the cycle the write master accepts it until the ring sees its response.
While four are in flight, the next record's ring write is not offered to the write master, and it
is offered only after one of their responses has been seen.

A ring write with a SLVERR or DECERR response stops the ring: ``RING_STATUS.STOPPED`` is set,
``RING_STATUS.ENTRY`` records the entry index, ``ERR_STATUS.RING`` and the error interrupt are set,
and ``RING_TAIL`` stays at the failed entry. No ring write is offered in the cycle in which the ring
sees that response, and the ring is stopped from the next cycle, the second after the response.
The only ring writes that follow the failed one are therefore those accepted by the write master
before the ring saw its response, and at most one that was offered and not yet accepted at that
time. Responses of these writes are ignored, and their records, which
have already left the queue through the completion port, are not written again. No job completes a
second time. Clearing ``CTRL.RING_EN`` clears the stop, and setting it again resumes writing at
``RING_TAIL``. An error response that returns while ``CTRL.RING_EN`` is clear sets
``ERR_STATUS.RING`` and ``RING_STATUS.ENTRY`` but not ``STOPPED``. ``RING_STATUS.ENTRY`` keeps the
last failed entry until the next ring error or reset.

Sense requests and ingest
-------------------------

The block reserves a slot of the sense buffer before it asks for any data. Each request names one
packet.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``job``, ``die``, ``page``
     - 7, 8, 24
     - job and its NAND address
   * - ``offset_idx``
     - 8
     - read-level offset of the retry list entry; 0 for a first read
   * - ``level_shift``
     - 8
     - the job's bound shift, signed, applied by the sequencer on top of the levels of
       ``offset_idx``
   * - ``sense_idx``
     - 2
     - 0 for hard reads; 0, 1 and 2 for the three sensings of a soft attempt
   * - ``transfer_only``
     - 1
     - 1 for the first read of attempt 0, whose page was sensed before submission
   * - ``beats``
     - 8
     - packet length, ceil(N / 512)
   * - ``slot``, ``seq``, ``epoch``
     - 6, 4, 8
     - tag that every beat of the packet must echo

The sequencer returns each request as one packet of exactly ``beats`` beats, with ``tuser`` equal to
the request's slot, sense index, sequence number and epoch. Bits of the last beat past N are
ignored. Packets for different slots may interleave beat by beat. ``s_axis_tready`` is high in every
cycle out of reset, so the port takes one beat a cycle, because ingest has priority at every
sense-buffer bank.

A beat is accepted into its slot when the slot has an open request and the beat's sequence number,
sense index and epoch match it. The epoch compared is the one sent in the request, so a write of
``EPOCH`` while reads are outstanding does not affect them. Any other beat is dropped and counted in
``CNT_TAG_DROPS``. This covers data for an aborted job, data requested before a reset, and the tail
of an over-long packet. A packet ends at its ``tlast`` or at its beat number ``beats``, whichever
comes first. It fails the step with status read error when it is short (``tlast`` before ``beats``
beats), long (no ``tlast`` on beat ``beats``), or has ``read_fail`` set on any beat. A long packet
closes the slot's request at beat ``beats``, so every later beat of it is dropped by its tag and
counted.

Registers
---------

APB accesses complete with ``pready`` high within 4 cycles. An access to an undefined address, a
write to a read-only register, or a write that the register refuses completes with ``pslverr`` high
and changes nothing. A read of a register held in this unit returns its value in the first cycle of
the access (``apb_psel`` high, ``apb_penable`` low), whatever cycle the access completes in.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4B594C01
     - block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``RING_EN``
   * - 0x008
     - ``EPOCH``
     - RW
     - 0
     - 7:0 epoch of new sense requests
   * - 0x00C
     - ``TIME``
     - RO
     - 0
     - free-running cycle counter, the time base of deadlines
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit 0 ``CPL``, bit 1 ``ERROR``, bit 2 ``DRAIN``, bit 3 ``TRACK``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x018
     - ``IRQ_COAL_COUNT``
     - RW
     - 1
     - 7:0 completions that set ``CPL``; 0 acts as 1
   * - 0x01C
     - ``IRQ_COAL_TIMER``
     - RW
     - 0
     - 23:0 cycles after the first uncounted completion that set ``CPL``; 0 disables
   * - 0x020
     - ``ERR_STATUS``
     - W1C
     - 0
     - bit 0 ``DUP_ID``, bit 1 ``RING``
   * - 0x024
     - ``ERR_JOB``
     - RO
     - 0
     - 6:0 id of the last duplicate submission
   * - 0x030
     - ``RING_BASE_LO``
     - RW
     - 0
     - 31:6 ring base; bits 5:0 read as zero
   * - 0x034
     - ``RING_BASE_HI``
     - RW
     - 0
     - 63:32 of the ring base
   * - 0x038
     - ``RING_SIZE``
     - RW
     - 0
     - 16:0 entries, a power of two from 2 to 65,536
   * - 0x03C
     - ``RING_HEAD``
     - RW
     - 0
     - 16:0 consumer index, written by firmware
   * - 0x040
     - ``RING_TAIL``
     - RO
     - 0
     - 16:0 producer index
   * - 0x044
     - ``RING_STATUS``
     - RO
     - 0
     - bit 0 ``STOPPED``, 31:16 ``ENTRY``
   * - 0x050
     - ``SLOT_QUOTA``
     - RW
     - 48
     - 6:0 slots that background jobs may hold together, 3 to 64
   * - 0x054
     - ``SLOT_STATUS``
     - RO
     - 64
     - 6:0 free slots, 22:16 slots held by background jobs
   * - 0x060
     - ``TBL_ADDR``
     - RW
     - 0
     - 9:0 word index, bit 12 bank, 18:16 table
   * - 0x064
     - ``TBL_DATA0``
     - RW
     - 0
     - 31:0 of the table word
   * - 0x068
     - ``TBL_DATA1``
     - RW
     - 0
     - 63:32 of the table word
   * - 0x06C
     - ``TBL_DATA2``
     - RW
     - 0
     - 7:0 are bits 71:64; a write stores the word and advances ``TBL_ADDR`` index
   * - 0x070
     - ``COMMIT``
     - WO
     - n/a
     - 2:0 table whose other bank becomes current
   * - 0x074
     - ``BANK_STATUS``
     - RO
     - 0
     - bit t is the current bank of table t; bits 11:8 current bank valid of profiles 0 to 3
   * - 0x078
     - ``REFCOUNT``
     - RO
     - 0
     - 7:0 reference count of the table and bank named in ``TBL_ADDR``
   * - 0x080
     - ``CORE_ENABLE``
     - RW
     - 0xFF
     - bits 5:0 hard cores, 7:6 soft cores; clearing a bit drains that core
   * - 0x084
     - ``CORE_STATUS``
     - RO
     - 0x00FF
     - 7:0 online, 15:8 draining
   * - 0x090
     - ``ABORT``
     - WO
     - n/a
     - 6:0 job id to abort
   * - 0x0A0
     - ``CNT_COMPLETIONS``
     - RC
     - 0
     - records entered into the completion queue
   * - 0x0A4
     - ``CNT_REJECTED``
     - RC
     - 0
     - rejected submissions
   * - 0x0A8
     - ``CNT_DUP_ID``
     - RC
     - 0
     - dropped duplicate submissions
   * - 0x0AC
     - ``CNT_TAG_DROPS``
     - RC
     - 0
     - ingest beats dropped by their tag
   * - 0x0B0
     - ``CNT_READ_ERRORS``
     - RC
     - 0
     - failed packets
   * - 0x0B4
     - ``CNT_MISCORRECTIONS``
     - RC
     - 0
     - zero-syndrome decodes with a bad CRC
   * - 0x0B8
     - ``CNT_DMA_ERRORS``
     - RC
     - 0
     - data writes with an error response
   * - 0x0BC
     - ``CNT_UNCORRECTABLE``
     - RC
     - 0
     - uncorrectable completions
   * - 0x0C0
     - ``CNT_HARD_DECODES``
     - RC
     - 0
     - hard-core decodes started
   * - 0x0C4
     - ``CNT_HARD_FAILS``
     - RC
     - 0
     - hard-core decodes that reached the sweep limit
   * - 0x0C8
     - ``CNT_SENSE_REQS``
     - RC
     - 0
     - sense requests issued
   * - 0x0CC
     - ``CNT_TRACK_SAMPLES``
     - RC
     - 0
     - tracking samples added to a group
   * - 0x0D0
     - ``CNT_TRACK_STALE``
     - RC
     - 0
     - tracking samples dropped as stale
   * - 0x0D4
     - ``CNT_SHIFT_CHANGES``
     - RC
     - 0
     - shift changes made by the tracking engine
   * - 0x100
     - ``TRACK_CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``, bit 1 ``POLARITY``
   * - 0x104
     - ``TRACK_WINDOW``
     - RW
     - 16
     - 7:0 samples per decision, 1 to 255
   * - 0x108
     - ``TRACK_FRACTION``
     - RW
     - 2
     - 4:0 decision fraction in sixteenths, 0 to 16
   * - 0x10C
     - ``TRACK_FLOOR``
     - RW
     - 8
     - 15:0 least corrected bits of a decision
   * - 0x110
     - ``TRACK_STEP``
     - RW
     - 1
     - 3:0 level steps of a shift change, 1 to 15
   * - 0x114
     - ``TRACK_LIMITS``
     - RW
     - 0x10F0
     - 7:0 lower limit, 15:8 upper limit, both signed
   * - 0x118
     - ``TRACK_GROUP``
     - RW
     - 0
     - 7:0 group of the tracking window
   * - 0x11C
     - ``TRACK_SHIFT``
     - RW
     - 0
     - 7:0 shift of that group, signed
   * - 0x120
     - ``TRACK_ACC``
     - RO
     - 0
     - 15:0 0-to-1 accumulator, 31:16 1-to-0 accumulator of that group
   * - 0x124
     - ``TRACK_COUNT``
     - RO
     - 0
     - 7:0 sample count of that group

Counters are 32-bit, saturate, and clear when read (RC); a write to a counter is refused. A read of a
write-only register (``COMMIT``, ``ABORT``) returns 0 without error. A counter holds an event from
at most two cycles after the cycle in which it happens, so a read whose first cycle is that cycle
or later shows it. ``SLOT_QUOTA`` refuses a value below 3 or
above 64, because a background soft attempt must be able to hold three slots. Range rules look at
the named field bits only; other bits of the write are ignored. ``RING_BASE_LO``,
``RING_BASE_HI`` and ``RING_SIZE`` refuse writes while ``CTRL.RING_EN`` is set, and ``RING_SIZE``
refuses a value that is not a power of two from 2 to 65,536. ``ABORT`` refuses an id that is not
live. ``CORE_ENABLE`` refuses a write that would leave no hard core enabled. A write that clears
both soft-core bits is taken. ``TRACK_WINDOW`` refuses 0, ``TRACK_FRACTION`` a value above 16,
``TRACK_STEP`` 0, and ``TRACK_LIMITS`` a lower limit above the upper one.

``IRQ_STATUS.CPL`` is set when the completions entered since it was last cleared reach
``IRQ_COAL_COUNT``, or when ``IRQ_COAL_TIMER`` is nonzero and that many cycles have passed since
the first of them. ``ERROR`` is set with any ``ERR_STATUS`` bit. ``DRAIN`` is set when a draining
core goes offline. ``TRACK`` is set when the tracking engine changes a shift. ``irq`` is the OR of
``IRQ_STATUS & IRQ_ENABLE``.

Table window
------------

Tables are written one 72-bit word at a time: ``TBL_ADDR`` names the table, bank and word index,
``TBL_DATA0`` and ``TBL_DATA1`` hold the low 64 bits, and a write of ``TBL_DATA2`` stores the word
and advances the index by one. The store is refused with ``pslverr`` when the bank is the current
bank of its table, or when its reference count is not zero, or when the index is outside the
table. Refused writes change nothing, not even the index. The index advances modulo 1,024. A
``COMMIT`` naming table 7 is refused.

.. list-table::
   :header-rows: 1

   * - Table
     - Id
     - Words
     - Content
   * - profile 0 to 3
     - 0 to 3
     - 1,024
     - words 0 and 1 header, 64 to 319 soft list, 512 to 1,023 hard list
   * - LLR maps
     - 4
     - 8
     - word m is ``kyl_llr_map_t`` of map m
   * - retry lists
     - 5
     - 16
     - word 2l bits 3:0 list length, bits 67:4 offsets 0 to 7; word 2l+1 bits 55:0 offsets 8 to 14
   * - scheduling
     - 6
     - 2
     - ``kyl_sched_word0_t`` and ``kyl_sched_word1_t``

The header, soft-list and hard-list words are ``kyl_prof_hdr0_t``, ``kyl_prof_hdr1_t``,
``kyl_soft_word_t`` and ``kyl_hard_word_t``; their meaning is in the algorithms document.

A write of ``COMMIT`` makes the other bank of the named table current. For a profile the commit
validates the header of the bank being committed and is refused with ``pslverr`` when any of these
holds: Z select above 2, mb of 0 or above 20, nb of 0 or above 160, nb · Z above 38,912, kb of 0 or
not below nb, soft count of 0 or above 1,024, hard words of 0 or above 512, sweep limit of 0 or
above 16, any threshold of 0, or (kb · Z) / 8 below user bytes + meta bytes + 4. A committed
profile bank is valid until its table is next committed away from it and rewritten. The LLR, retry
and scheduling tables are not validated. Every commit of a profile bank increments that bank's 8-bit
generation.

Requests that meet on one resource resolve as follows.

* A commit takes effect in the cycle in which its ``COMMIT`` write completes (``apb_pready``
  high). A submission transferred before that cycle binds to the bank that was current before the
  commit, and one transferred in that cycle or later to the new bank.
* A table write and a commit in the same cycle cannot happen, because both come from the APB.
* A commit back to a bank with a nonzero reference count is allowed; the bank was not rewritten.
* A reference count that falls to zero in the cycle of a refused table write does not change the
  refusal.

Scheduling table
~~~~~~~~~~~~~~~~

Word 0 holds the four class weights (byte c for class c), the soft share in 256ths, the credit
window in iterations and the aging shift. Word 1 holds a 4-bit class mask for each core (core c in
bits 4c+3:4c, bit k allowing class k). After reset both banks hold weights of 0, a share of 64, a
window of 16, an aging shift of 4 and masks of all ones. The scheduling table is swapped whole at
commit and no job binds to it.

Read-level tracking
-------------------

The block keeps a signed read-level shift for each of 256 tracking groups, in the sequencer's level
steps. A positive shift moves every read level of the group up. The channel sequencers hold the
same shifts, sense every first read of a group at its shift, and learn of every change on the
level-update port. Bit value 1 is the lower-voltage state, so with ``POLARITY`` clear an excess of
0-to-1 corrections (read 0, decided 1) raises the shift and an excess of 1-to-0 corrections lowers
it. This holds for a page whose every read level has 1 below it and 0 above it. On a page whose
levels alternate, the corrections of a common drift cancel, so tracking should not be enabled for
its jobs. Reset sets every shift to 0.

Binding and sense requests
~~~~~~~~~~~~~~~~~~~~~~~~~~

A submission transferred in cycle s with ``track_en`` set binds the shift that its group holds in
cycle s. A shift change takes effect at the end of a cycle, so a submission in the cycle of a change
binds the old shift and one in the next cycle the new shift. A submission with ``track_en`` clear
binds 0. The job keeps its bound shift to its completion, and every sense request of the job, the
transfer-only first read included, carries it in ``level_shift``.

Samples
~~~~~~~

A completion is a tracking sample when its status is ok, ``track_en`` was set, and ``final_step``
is 0. No other completion feeds the engine: re-read steps, the soft attempt, and completions with
status rejected, aborted, uncorrectable, read error or DMA error are ignored, and so is every
completion while ``TRACK_CTRL.ENABLE`` is clear. The cycles below count from cycle e, in which the
record enters the completion queue. A record that enters an empty queue, or one whose only record
leaves in that cycle, is offered on ``cpl_valid`` from cycle e + 1, with the ring disabled.

* In cycle e + 1 the sample is checked. It is ignored when ``ENABLE`` is clear in that cycle. It is
  stale when ``read_shift`` differs from the shift that its group holds in cycle e + 1.
* A sample that passed the check is also stale when its group's shift changes, by the engine or by
  firmware, at the end of cycle e + 1, e + 2 or e + 3, or by a firmware write at the end of cycle
  e + 4.
* Otherwise the sample is added at the end of cycle e + 4, and a decision that changes the shift
  takes effect then, so the new shift is held from cycle e + 5.

A stale sample is counted in ``CNT_TRACK_STALE`` and changes nothing else. Every sample that is
added is counted in ``CNT_TRACK_SAMPLES``. Both counts are made at the end of cycle e + 4, also for
a sample whose check failed, so every sample checked with ``ENABLE`` set is counted once. Samples are added in the order of their records, at most
one a cycle, and each is added to the group's values as left by every sample added before it.

Accumulators and decision
~~~~~~~~~~~~~~~~~~~~~~~~~

Each group holds a 0-to-1 accumulator a and a 1-to-0 accumulator b of 16 bits and a sample count of
8 bits. A group is fresh after reset and after every change of its shift, and a fresh group's
values are 0. Adding a sample adds its ``corr_0to1`` to a and its ``corr_1to0`` to b, each
saturating at 65,535, and raises the count, saturating at 255. When the count then reaches
or passes ``TRACK_WINDOW`` the engine decides, with w = a + b (17 bits), F = ``TRACK_FRACTION`` and the other
tracking registers:

* up when 16 · (a − b) > F · w and w ≥ ``TRACK_FLOOR``;
* down when 16 · (b − a) > F · w and w ≥ ``TRACK_FLOOR``;
* no move otherwise.

With ``POLARITY`` set up and down swap. Up raises a shift s below the upper limit u to
min(s + step, u), and down lowers a shift above the lower limit l to max(s − step, l). A shift
already at or beyond the limit in the direction of the move is left as it is. The group then
starts afresh: when the shift changed it is fresh, and otherwise a, b and the count are set to 0.
The products and sums are exact, so no decision depends on a rounding. A change made by the engine
raises ``IRQ_STATUS.TRACK`` and is counted in ``CNT_SHIFT_CHANGES``. Both hold the change from
the second cycle after the cycle at whose end it is made, so a read whose first cycle is that cycle
or later shows it, and one that completes in it or earlier does not.

Registers of the engine are sampled in the engine's own cycles. A write of ``TRACK_CTRL``,
``TRACK_WINDOW``, ``TRACK_FRACTION``, ``TRACK_FLOOR``, ``TRACK_STEP`` or ``TRACK_LIMITS`` applies to
every sample whose record enters the completion queue 4 or more cycles after the write completes.
For a sample already in flight the order is free.

Firmware window
~~~~~~~~~~~~~~~

``TRACK_GROUP`` names the group seen through ``TRACK_SHIFT``, ``TRACK_ACC`` and ``TRACK_COUNT``.
A read of ``TRACK_SHIFT`` returns the shift that the group holds in the first cycle of the access
(``apb_psel`` high, ``apb_penable`` low). A write of ``TRACK_SHIFT`` sets it and takes
effect at the end of the cycle in which the write completes (``apb_pready`` high). It counts as a
change of the shift, also when the value is the same, so the group becomes fresh and is sent on the
level-update port, and samples in flight become stale as above. It is not counted in
``CNT_SHIFT_CHANGES`` and does not set ``TRACK``. Firmware may write any value, also one outside
the limits. A firmware write and an engine decision for the same group at the end of one cycle
resolve to the firmware write, and the engine's sample is stale.

Reads of ``TRACK_ACC`` and ``TRACK_COUNT`` return the group's values, 0 for a fresh group. Their
order against a sample whose record entered the queue up to 4 cycles before the read completes is
free. Such a read takes the engine's RAM port in a cycle in which no sample is checked, so it
completes within 4 cycles of the first such cycle after its access starts.

Level-update port
~~~~~~~~~~~~~~~~~

Every change of a group's shift, by the engine or by firmware, marks the group dirty, and reset
marks all 256 groups dirty. The port offers one dirty group at a time on ``lvl_valid`` with
``lvl_data`` (group and shift), and an offer stays unchanged until ``lvl_ready`` takes it. An offer
made from cycle t + 1 carries the shift that the group held in cycle t, and clears its dirty mark at
the end of cycle t. A change at the end of cycle t or later marks it dirty again, so it is offered
again after the offer in progress. When a group is dirty in cycle t, because it was marked at the end of an earlier cycle, and the
port holds no offer in cycle t or its offer is taken in that cycle, a new offer is made from cycle
t + 1. Dirty groups are offered in round-robin order: the next offer is
the first dirty group after the last one offered, in increasing order modulo 256, and after reset
the first is group 0. Changes to a group that wait for the port are merged, so the group is sent once
with its latest shift. The port never holds a completion or a sample.

After a reset the port sends all 256 shifts (0) once, so the sequencers, which are not reset with
the block, return to the block's values. Firmware can then write saved shifts through
``TRACK_SHIFT``.

Cross-page parity
-----------------

This section specifies cross-page parity and erasure-aware decoding. The feature is specified and
not yet part of ``kyl_top``: the unit ``kyl_parity`` is built on its own, and the fields, registers
and rules of this section are not in the shipped build, whose types and register map are those of
the sections above. An access to one of the registers below is refused as undefined until the
feature is integrated.

Firmware protects each codeword with an XOR parity across a stripe of pages on other dies, so the
codewords of one stripe at one position XOR to zero. The block adds decoded codewords of a stripe
(members) into one of four parity accumulators, and decodes a codeword that stayed uncorrectable,
or could not be read, from its own sensings and that accumulator (a combine). Firmware runs the
stripe, and the block never learns its addresses.

Each accumulator holds a codeword image of up to 76 words of 512 bits, with codeword bit i in bit
i mod 512 of word i / 512. It is either open or closed, and it keeps a fresh flag, a word count and
three counts of members: added, failed and lost. While the accumulator is fresh its image reads as
zero and its word count as 0. The counts are 8 bits and saturate at 255.

Fields
~~~~~~

The submission and completion types grow at their most significant end, so every existing field
keeps its bit position. ``kyl_sub_t`` grows from 188 to 194 bits and ``kyl_cpl_t`` from 154 to 184
bits.

.. list-table::
   :header-rows: 1

   * - Record
     - Field
     - Bits
     - Meaning
   * - submission
     - ``par_role``
     - 189:188
     - 0 none, 1 member, 2 combine, 3 reserved
   * - submission
     - ``par_acc``
     - 191:190
     - accumulator of a member or combine
   * - submission
     - ``read_lost``
     - 192
     - the combine's own read is lost: no sensing, every channel LLR 0
   * - submission
     - ``par_even``
     - 193
     - the codeword is the parity page of a stripe with an even number of data pages
   * - completion
     - reserved
     - 159:154
     - zero
   * - completion
     - ``par_added``
     - 167:160
     - added count of the accumulator, for an admitted combine; 0 otherwise
   * - completion
     - ``par_failed``
     - 175:168
     - failed count, as ``par_added``
   * - completion
     - ``par_lost``
     - 183:176
     - lost count, as ``par_added``

In the ring record the counts are bytes 20, 21 and 22. ``par_acc`` is ignored when ``par_role`` is
0, and ``par_even`` applies with any role.

The four parity weights are part of each LLR map. Word m of table 4 holds the weight for k failed
members of map m in bits 53 + 4k to 50 + 4k (k = 0 to 3, the last for three or more), as an
unsigned value 0 to 15. Bits 71:66 are reserved. The weights are written, committed and bound with
the map under the rules of Table window and Banks, so a job keeps the weights of the LLR bank it was
bound to at admission.

Members
~~~~~~~

A member job is an ordinary job of any class. It runs the ladder from its start step, and each
stream of its decisions through the output path is a member stream of its accumulator.
``kyl_parity`` reads word k of the accumulator's image, XORs beat k of the stream into it and
writes the result into a second copy, one word a cycle. The verdict of the post-decode check
decides at the end of the stream:

* A stream whose CRC passes, or that belongs to a decode of step 16 (the ladder's last), is
  committed: the written copy becomes the image, the fresh flag clears and, on the first commit
  since the accumulator was opened, the word count is set to the stream's words.
* A stream whose CRC fails at a step below 16 is dropped, because the ladder goes on from it. The
  image stays as it was.
* A stream whose words differ from the word count of an accumulator that is not fresh is dropped
  whatever its verdict.

The soft decode of step 16 of a member always streams, also when it fails with a nonzero
syndrome. That stream carries the decisions x_B of the algorithms document, section Soft decoder,
writes no host memory, and the job completes uncorrectable with that decode's syndrome weight, as
it does without the feature. Every other stream writes host memory as without the feature. The job table takes the
result of a member's step only after its stream has been committed or dropped, so when firmware
sees the completion of every member the accumulator is final.

``kyl_parity`` records for every member job what it committed: added (a committed stream whose
decode succeeded with a passing CRC), failed (any other committed stream) or nothing. A member
commits at most one stream, because a commit always ends its ladder. At the end of the cycle after
the member's record enters the completion queue, the accumulator's added, failed or lost count is
raised by one as its record says, whatever the completion status, and the record is cleared. An abort or a DMA error
therefore changes the counts only through what was committed. A rejected member was never a
member and is not counted.

Member streams run at one beat a cycle and never stall the output stream. A member stream of an
accumulator whose previous stream still waits for its verdict is not granted by the output arbiter
until that stream has been committed or dropped, and streams of other cores are granted in the
meantime. The check of every stream passes through ``kyl_parity`` on its way to the write master,
which makes the check end 10 cycles after the core's last word, 2 cycles later than Time
accounting gives for the build without the feature.

Combine jobs
~~~~~~~~~~~~

A combine job decodes one codeword on a soft core with the three-sense map, starting at step 16
whatever its ``start_step``, which is not checked. With ``read_lost`` clear it senses three times
as the soft attempt does. With ``read_lost`` set it requests no sensing, holds no slot and becomes
eligible for a soft decode at its read event. Its decodes follow the soft attempt of the ladder:
status ok after a decode whose CRC passes, uncorrectable otherwise.

The LLR generator reads the accumulator's image beside the slot words. For every lane of a column
below Z, with a the accumulator bit of the lane's codeword bit and L the channel LLR (the map's
``three_sense[p]`` as a 5-bit two's-complement value, or 0 when the read is lost), the lane's LLR is

   L' = max(−15, min(15, L + W)) for a = 0, and L' = max(−15, min(15, L − W)) for a = 1.

Lanes at and above Z stay zero. W is bound at admission: it is 0 when the accumulator's lost count
is above 0, and otherwise the weight for min(failed, 3) failed members of the job's map in the
LLR bank that the job binds. The counts and the image cannot change while a combine is live, so a
reload of the job after a cancel, a yield or a drain uses the same image and weight.

The completion of an admitted combine carries the accumulator's three counts. Its correction counts
are against its sense-0 read, and 0 when its read is lost. A combine is never a tracking sample,
since its final step is 16.

With no failed member the image is the codeword itself. With one failed member it is the codeword
plus that member's residual errors, so where the image and the sensed read disagree their LLRs
cancel towards zero and the decoder sees erasures rather than errors.

CRC of a parity page
~~~~~~~~~~~~~~~~~~~~

The CRC-32 is affine. The parity page of a stripe with an even number of data pages therefore
stores the CRC of its data XOR C0(D), the zlib CRC-32 of D zero bytes, where D is ``user_bytes`` +
``meta_bytes`` of the job's profile bank. With ``par_even`` set the post-decode check passes when
the stored CRC S equals crc32(data) XOR C0(D). The raw CRC register after the message and S then
ends at R0(D), the raw register after D + 4 zero bytes, where an unmarked codeword ends at
DEBB20E3h.

.. list-table::
   :header-rows: 1

   * - Profile
     - D
     - C0(D)
     - R0(D)
   * - ``production``
     - 4,284
     - AD27039Dh
     - E175CAF3h
   * - ``z128``
     - 2,140
     - B3636F01h
     - 393411C9h
   * - ``z64``
     - 1,068
     - B708328Ah
     - E66CEB65h
   * - ``heavy``
     - 236
     - 00676D9Ch
     - 439EDBECh

A profile with D of 0 has C0 of 0, so the mark changes nothing for it. Because an all-zero codeword
passes the marked check, a combine whose read is lost and whose weight is 0 is rejected (see
Admission).

Admission
~~~~~~~~~

A member or combine job is live for the rules below from the check of its submission until the end
of the cycle after its record enters the completion queue. Its completion is offered no earlier
than that cycle, so a submission made after firmware has seen the completion sees the job gone
and the counts updated. A submission is checked in the cycle after its transfer and sees every
submission transferred before it and every change that took effect at the end of an earlier cycle,
so the live counts are exact at admission.

Besides the checks of Submission, a job is rejected when any of these holds:

* ``par_role`` is 3, or ``read_lost`` is set and ``par_role`` is not 2;
* it is a member or combine and its accumulator is closed;
* it is a member and a combine of its accumulator is live;
* it is a combine and a member or another combine of its accumulator is live;
* it is a combine and its accumulator is fresh (no stream committed since it was opened);
* it is a combine and the accumulator's word count differs from ceil(N / 512) of the current bank
  of its profile;
* it is a combine, ``read_lost`` is set and its weight W is 0.

A rejected job is not live for these rules and its completion carries counts of 0.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0D8
     - ``CNT_PAR_COMMITS``
     - RC
     - 0
     - member streams committed
   * - 0x0DC
     - ``CNT_PAR_DROPS``
     - RC
     - 0
     - member streams dropped
   * - 0x140
     - ``PAR_OPEN``
     - WO
     - n/a
     - 1:0 accumulator to open
   * - 0x144
     - ``PAR_CLOSE``
     - WO
     - n/a
     - 1:0 accumulator to close
   * - 0x150 + 4a
     - ``PAR_STATUS0`` to ``PAR_STATUS3``
     - RO
     - 2
     - bit 0 ``OPEN``, bit 1 ``FRESH``, bit 2 ``COMBINE`` (a combine is live), 15:8 ``MEMBERS``
       (live members), 22:16 ``WORDS`` (word count) of accumulator a
   * - 0x160 + 4a
     - ``PAR_COUNTS0`` to ``PAR_COUNTS3``
     - RO
     - 0
     - 7:0 added, 15:8 failed, 23:16 lost of accumulator a

A write of ``PAR_OPEN`` opens the accumulator, sets its fresh flag and clears its word count and
counts. A write of ``PAR_CLOSE`` closes it and keeps its counts for reading. Both are refused with
``pslverr`` while a member or combine of the accumulator is live, and a submission transferred in
the cycle before the first access cycle of the write counts as live for this rule when it names the
accumulator as member or combine, even if it is then rejected. Opening an open accumulator that no
live job names starts it afresh, and closing a closed one is accepted and changes nothing. Both
writes complete like ``ABORT``, two cycles after the setup cycle, and take effect for admissions at
the end of their first access cycle: a submission transferred in that cycle or later sees the new
state. Reads of both return 0. The status and counts registers return the state of the first
access cycle of the read. Counts raised at the end of cycle t are seen by a read whose first access
cycle is t + 1 or later, and an open clears the counts and word count at the end of the cycle after
its first access cycle.

When requests meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - verdict of a member stream and a new member stream of the same accumulator in one cycle
     - the new stream is granted only after the commit or drop, and reads the image that it left;
       a stream of another accumulator, or one that is not a member stream, is not held
   * - ``PAR_OPEN`` or ``PAR_CLOSE`` whose first access cycle is the check cycle of a submission
       naming the accumulator
     - the write is refused; the submission sees the accumulator as before the write
   * - ``PAR_OPEN`` or ``PAR_CLOSE`` around cycle f, in which the record of the accumulator's last
       live member enters the completion queue
     - refused when its first access cycle is f + 1 or earlier, accepted from f + 2; the member is
       counted at the end of f + 1, before an accepted open clears the counts
   * - abort of a member before its last stream is granted
     - the decode is stopped or finishes as Abort gives; a stream that is granted is committed or
       dropped by its verdict, and a member with nothing committed is counted lost
   * - abort of a member after its commit
     - the commit stands and the member is counted by its record when its record enters the
       completion queue
   * - member stream whose words differ from the word count
     - dropped and counted in ``CNT_PAR_DROPS``; the member completes as its check gives and is
       counted lost
   * - combine whose profile gives another word count
     - rejected at admission
   * - DMA error on a member's write after its stream was committed
     - completion with status DMA error; the member is counted added or failed by its record
   * - DMA error on a member's write after its stream was dropped
     - completion with status DMA error; the member is counted lost
   * - drain of a soft core that holds a combine context
     - a host combine finishes on the core; a background combine is handed back and reloaded
       elsewhere from its channel LLRs, the same image and the same weight
   * - bank commit of the LLR table during a combine's load, or between a cancelled load and its
       reload
     - no effect on the job, which keeps its bound bank and weight
   * - reset in any of these cases
     - every accumulator is closed and fresh, every count, word count, record and live count is
       cleared, and a stream or verdict in flight is discarded; jobs in flight get no completion,
       as for any reset, and firmware opens the accumulators again and restarts its stripes

Reset
~~~~~

Reset closes the four accumulators, sets their fresh flags and clears their word counts, counts and
the records of all jobs, so nothing depends on the content of the accumulator RAMs.
``PAR_STATUS`` reads 2 (fresh, closed) after reset.

Cores and drains
----------------

Clearing a bit of ``CORE_ENABLE`` drains that core: it takes part in no further election, finishes
the work it must keep, then goes offline, clears its ``CORE_STATUS`` draining bit and sets
``IRQ_STATUS.DRAIN``. Setting the bit again puts the core back online at once, also while it
drains. ``CORE_STATUS`` shows both bits for all eight cores, and a core is never draining while
offline. A hard core finishes both of its buffers, including a load in progress. A soft core
finishes its host contexts and hands its background jobs back to the job table, which restarts them
on an enabled soft core (see the soft-pool document, Drains).

Both soft cores may be drained and left offline together. Soft work then waits in the job table,
host work included, until a soft core is enabled again, so firmware must not leave the soft pool
offline while it relies on the start bound of escalated host jobs. At least one hard core must stay
enabled, because every job starts with a hard decode.

Abort
-----

A write of ``ABORT`` marks a live job. The job completes with status aborted at its next step
boundary: when it is eligible and waiting for a core it completes at once, unless a dispatch of it
made before the abort reaches the job table in the next cycle, in which case it completes when that
decode is done; when a read of it is
outstanding it completes once every packet it requested has ended, unless one of them fails first
(Completion), and a soft attempt that is still gathering its three slots requests no further
sensing; when a core holds it, it
completes when that core's decode, and any output of it, is done. A job whose completion is already
decided at that boundary completes with that status instead.

A read that has requested no packet requests none after the abort: a single-slot read that waits
for its slot (the first read of a job, or the first re-read of a job submitted with ``start_step``
1 to 15), a soft attempt that waits for its first slot, at the head of the gather queue or behind
the soft attempt that gathers, and a re-read that waits for room in the sense request FIFO. Let a be
the cycle in which the job table takes the abort, the cycle before ``pready`` of the ``ABORT``
write. A read issued in cycle a or a + 1 still requests its packet. Otherwise the read is dropped
in the first cycle from a + 3, or from the second cycle after its request reaches recovery if that
is later, in which no packet ends at ingest, no gathering soft attempt that holds slots is
dropped and no other waiting read is dropped. Its read ends in that cycle without a packet, so the
job completes without waiting for a slot or for room. Kyllini-LDPC slots, ingest and sense buffer,
section Aborts and failed packets, gives the rules in full.

Time accounting
---------------

Wait cycles count every cycle from the end of a step's read to the dispatch of the step, and every
cycle in which a preempted job waits to resume. A step whose data is decoded again on a soft core
also counts as wait every cycle from the hard core's result, or the out-done of its miscorrected
output, to the soft dispatch, and as execution the cycles from that dispatch to the soft decode's
result or the end of its output. A read ends when the last packet it requested ends
at ingest, 2 cycles after that packet's last beat, and the cycles in which its completion
waits behind other events of the job table count as wait. Execution cycles count every cycle from
the dispatch of a step to its decode result or, for a successful decode, to the end of its output,
which is the later of its last write response and the end of its CRC check. The check ends 9 cycles
after the core's last word, so the output ends at most 33 cycles after the last write response
unless the sense buffer or the AXI write channel stalls the tail of the stream. The bound holds
while the completion path has room for the job's completion. While the completion queue is full,
because the completion port is held or the ring is full, a finished output waits for room before
its end is counted, and those cycles count as execution. Such an output ends no later than the
cycle in which its completion is offered. Cycles in which the job waits for sense data count in
neither. Both totals are 32-bit and saturate.
