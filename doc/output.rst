Kyllini-LDPC output path
========================

A core that ends a decode with a zero syndrome streams every word of its decisions to the output
arbiter (``kyl_out_arb``). The granted stream passes through the post-decode check
(``kyl_post_check``), which reads the slot's sense-0 words beside it, and the user data and metadata
go on to the write master (``kyl_dma``). Once every write of the step has its response, the job
table gets ``out_done``. The job table then builds the completion, which enters the completion
queue (``kyl_cpl``) and leaves through the completion port and the ring. Every stage carries one
512-bit beat per cycle, and no stage waits for the end of a codeword before it passes data on.

Arbitration
-----------

The arbiter grants the first beat of a stream in rotation among the cores that offer one, then
holds the grant until the beat with ``out_last``. The two soft cores are sources 6 and 7.

Each core has its own ready, a flop of the arbiter, and at most one of them is high. The ready of
the granted core is set for the next cycle while the output queue (two beats, its head on the
stream to the check) will have room for a beat after the pushes and pops of the current cycle, so
a stream passes at one beat per cycle. When a last beat is taken, the grant passes at the same
edge to the next core that offers a first beat, and the new stream starts in the next cycle. The
core whose last beat was taken does not request in that cycle, because its next beat can show only
a cycle later. If no other core offers one, its ready stays high, so it can start its next stream
without a gap. A first beat offered while no ready points at its core waits one cycle.

.. list-table:: Arbiter timing while the check takes every beat
   :header-rows: 1

   * - Beat
     - Taken
     - On the stream to the check
   * - any beat of the core that holds the ready
     - in the cycle of its offer
     - 1 cycle after its offer
   * - first beat, no ready on its core, no stream in progress
     - 1 cycle after its offer
     - 2 cycles after its offer
   * - first beat granted while another stream passes
     - in the cycle after the last beat of that stream is taken
     - 1 cycle after it is taken

The header of every core is registered in every cycle, and a beat takes the registered copy of its
core. A core must therefore hold the header of a stream from the cycle before its first beat to its
last beat. Both cores set it when the unload starts, at least two cycles before the first beat,
and an assertion of the arbiter checks the rule for every offered beat.

Post-decode check
-----------------

Each beat is first planned from the header of the job's profile bank and registered in a skid buffer
with its plan, so the read request leaves from flops. The input's ``in_ready`` is a flop that
follows the skid buffer's spare entry one cycle ahead. The plan takes the byte counts of the bank,
its data beat count and its tail lanes from registers that follow the profile headers one cycle
late. A bank's header is written only while no job references it, so the lag is never seen. The beat
then issues in the cycle in which its read of the same word of the slot is accepted on port 3 of the
sense buffer, while fewer than four reads are in flight. The read data comes back in read order
three cycles later, or later by the cycles that the read waits for its bank. The decisions wait for
it in a queue of four beats and meet it in the count stages, so a read that waits stalls the stream
only once four reads are in flight. The data path to the write master runs on from issue without
stalls.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - plan
     - stream layout of the profile bank, byte counts left of the data and of the CRC message,
       strobes, lane mask
   * - 0
     - read request, held until the sense buffer accepts it
   * - 1
     - data beat into the output queue; CRC byte mask and four partial parities per register bit
   * - 2
     - read in the sense buffer, decisions in their queue; CRC data term
   * - 3
     - decisions against the arriving read data, masked to N, and ones per 32-bit chunk; CRC register
       update
   * - 4
     - ones per beat; CRC padding removal, first two steps
   * - 5
     - saturating totals of the stream; padding removal, next two steps
   * - 6
     - totals complete; padding removal, last two steps
   * - 7
     - residue compare; check of the stream into the check queue

The table counts from issue for a read that finds its bank free. A read that waits delays the count
stages by the cycles that it waits, while the CRC stages run on, so the CRC result of a stream
waits in a queue of eight results until the counts of that stream are done.

N is a multiple of 64, so bits past N in the last word are masked per 64-bit lane. The counts
saturate at 65,535.

The data beats are the first ceil(D / 64) words, where D is user bytes plus metadata bytes of the
job's profile bank. Strobes are low for bytes past D. A profile with D of 0 sends one beat with
every strobe low and a beat count of 0, and the write master makes no write for it. The check of a
stream (CRC result and both counts) leaves on its own queue in stream order, because it is known
only after the last word of the codeword, well after the last data beat.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
     - Notes
   * - data
     - ``wr_valid``, ``wr_ready``, ``wr_data``, ``wr_strb``, ``wr_last``, ``wr_beats``,
       ``wr_hdr``
     - ``wr_beats`` is the step's data beat count on every beat
   * - check
     - ``check_valid``, ``check_ready``, ``check_data`` (``kyl_check_t``)
     - one per stream, in stream order

The output queue holds 4 beats and the check queue 8 checks. A beat that will enter the output
queue issues only when the queue and the beat in stage 1 leave room for it, and a last beat
only while fewer than 8 checks are owed to the write master. Both credits only grow while the
input waits, so the read request never drops while it waits for the sense buffer.

CRC pipeline
~~~~~~~~~~~~

The CRC register R is the raw reflected register of the zlib CRC-32. One full beat d updates it as
R' = A · R ⊕ B · d over GF(2), where A and B are constant matrices of the beat (32 × 32 and
32 × 512). The term B · d does not depend on R, so it is computed ahead in two stages: four parities
per register bit over 128-bit quarters of the beat, then their XOR. The update of R is the only
loop and holds a 32-input XOR per bit. The first beat of a message uses the constant A · FFFFFFFFh
in place of A · R.

The message is the D data bytes followed by the four stored CRC bytes, so it spans up to two more
beats than the data. Bytes of its last beat past the message are zeroed, and the register after
that beat carries p extra zero bytes (0 ≤ p ≤ 63). They are taken back by the inverse zero-byte
matrices for 32, 16, 8, 4, 2 and 1 bytes, two per stage, as selected by the bits of p. A message
followed by its own CRC leaves the raw register at DEBB20E3h, and the check compares with that
value. This is the same as comparing the stored bytes with the CRC of the data, because the map
from the stored bytes to the register is one to one.

The matrices are in the constant package ``kyl_crc32_table``. Its generator ``kyl_crc32_table.py``
beside it derives them from the polynomial and checks the whole pipeline model against zlib before
it writes the package.

Write master
------------

User data and metadata are written to consecutive addresses from ``buf_addr``. A data burst starts
at the first beat of a step or after the previous burst's last beat, and its length is the smallest
of 16, the beats left to the next 4 KB boundary and the beats left in the step. The address and
data of a burst enter their channel queues in the same cycle, so the W channel never runs ahead
of AW by more than the slave allows.

.. list-table::
   :header-rows: 1

   * - Field
     - Data write
     - Ring write
   * - ``awid``
     - 0
     - 1
   * - ``awlen``
     - burst length − 1, at most 15
     - 0
   * - ``awsize``, ``awburst``, ``awcache``, ``awprot``
     - 6, INCR, 0011, 000
     - 6, INCR, 0011, 000
   * - ``wstrb``
     - low past the data on the step's last beat
     - all high

A ring write is placed only between data bursts, and it goes first when it waited there in the
cycle before the boundary. At most ``CFG.dma_outstanding`` writes of either id have an address
issued and no response.

The data ready and the ring ready are flops, set for the next cycle from the room that the address
and data skid buffers, the write credit and the step queue will have after the pushes and pops of
the current cycle, and from whether the next beat starts a burst. Data beats flow at one per cycle
while the bus takes them, and the flop adds no cycle to their path. A beat waits while the step queue is full, also when it is not the last of its step. A ring
write is accepted no earlier than the cycle after it is offered, so the completion queue can issue
one ring write every three cycles.

Response tracking
~~~~~~~~~~~~~~~~~

Responses of one id return in order, so the data responses close the steps in the order of their
bursts. Every data burst leaves a mark in a queue of ``CFG.dma_outstanding`` entries when its
address is issued, set when the burst ends its step. Each data response takes the oldest mark and
adds its error to the step's, and the response that takes a set mark closes the step. The closed
step's error bit enters a queue of as many entries as the step queue, and a step enters the step
queue with its burst count at its last beat. The head step is complete when it has no bursts or
the oldest closed step is its own. It then waits for its check, and sends ``out_done`` with
``dma_error`` set if any response was SLVERR or DECERR. The checks enter a receive slice of two
entries (``kyl_rx_slice``), so ``check_ready`` is a flop and a check can complete an ``out_done``
from the cycle after it is taken. The slice passes one check a cycle, so an ``out_done`` can follow
another in the next cycle.

``bready`` is high in every cycle after reset. A complete step that waits for ``out_done`` holds
back neither the responses nor the W beats of the steps behind it, so the burst in progress ends
and a waiting ring write is placed at the next burst boundary. Later steps go on writing until the
step queue is full, and a step whose responses are all in by the time it reaches the head sends
its ``out_done`` as early as the cycle after the one before it.

``evt_dma_error`` pulses for each data response with an error, and ring responses go straight back
to the completion queue.

Completion queue and ring
-------------------------

The queue is a ``kyl_fifo`` of ``CFG.cpl_fifo_depth`` records, and ``evt_completion`` pulses when a
record enters it. The pulse is the AND of the entry's valid and the registered ready, and the
register slave takes it into a flop. Its ready is a register: it is high in the cycle after the queue held fewer
records than its depth, counting a record that entered in that cycle but not one that left. A full
queue therefore takes a new record one cycle after its head leaves. The head record is offered on the completion port and, while the ring is enabled
and not stopped, to the ring. It leaves when the port has taken it and its ring write has been
accepted by the write master, in either order. With the ring disabled or stopped, the port alone
decides.

A ring write goes to ``RING_BASE + 64 · (issue mod RING_SIZE)``, where the issue index counts ring
writes accepted by the write master. Ring responses from the write master enter the queue through a
register, and the ring acts on each of them in the cycle after its handshake. Up to 4 ring writes
can wait for their responses, so the ring keeps its pace of one write every three cycles only while
a write's round trip, from its offer to the cycle in which the ring acts on its response, takes no
longer than four writes at that pace, and completions wait otherwise. The record holds ``kyl_cpl_t`` in bits 153:0 and the phase in bit 511. The phase is 1
while bit log2(``RING_SIZE``) of the issue index is 0.

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Update
   * - issue index
     - 17
     - +1 when a ring write is accepted; set to the tail when a write fails
   * - ``RING_TAIL``
     - 17
     - +1 on each OKAY ring response, in order
   * - ``RING_STATUS.STOPPED``
     - 1
     - set by a failed ring write while ``RING_EN`` is set; clear while ``RING_EN`` is clear
   * - ``RING_STATUS.ENTRY``
     - 16
     - ``RING_TAIL mod RING_SIZE`` at the failed write

The ring counts as full when the issue index minus ``RING_HEAD`` equals ``RING_SIZE``. Note that
this is the tail rule of the interface with writes in flight counted as used, so that no entry is
written before firmware has consumed it. While the ring is full the head waits and the port does
not offer it. Once the port has offered a record, the offer holds until it is taken.

A ring write that gets SLVERR or DECERR stops the ring and pulses ``ring_error`` for one cycle with
the entry index. Records whose ring writes were accepted behind the failed one have already left
the queue. Their responses are counted as stale and ignored, so the tail stays at the failed entry,
and no new ring write is offered until they are all in. A ring write that was offered but not yet
accepted when the ring acts on the failure goes out and is also stale. Because the failure is acted
on a cycle after its response, this can be a write that was offered in the cycle of the response. After firmware clears and sets
``RING_EN``, writes resume at the failed entry. Responses to writes made before ``RING_EN`` was
cleared still advance the tail.

Cross-page parity
-----------------

The output path's part of cross-page parity is specified here and not yet built into ``kyl_top``.
The rules are those of the interface document, section Cross-page parity.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rule with the feature
   * - output arbiter
     - A core whose stream is a member stream of a marked accumulator takes no part in the
       rotation. The arbiter marks the accumulator when it grants a member stream's first beat and
       clears the mark on ``settle_valid`` of ``kyl_parity``, so other streams pass while one waits.
   * - post-decode check
     - A stream with ``par_even`` set starts its CRC register at 0, in place of the constant
       A · FFFFFFFFh of its first beat, and passes when the register ends at 0. A failed member stream (header ``failed`` set) sends one beat with every
       strobe low and a beat count of 0, so the write master makes no write for it, as for a
       profile with D of 0. A lost-read combine issues no sense-buffer read and reports correction
       counts of 0. The check channel goes to ``kyl_parity``.
   * - write master
     - The check channel comes from ``kyl_parity`` through an input register. ``out_done`` carries
       the header's ``failed`` bit and syndrome weight.

The register is affine in the message and the zero message of D + 4 bytes is a valid marked
codeword, so a register started at 0 ends at 0 exactly when the register started at FFFFFFFFh ends
at R0(D). The check therefore needs no constant per byte count.

Reset
-----

Every valid, the queues, the pointers and the burst and step state are reset. ``bready`` and the
ready of every queue are low while ``rst_n`` is low. Data registers of the pipelines are not reset,
because a valid bit guards each of them.
