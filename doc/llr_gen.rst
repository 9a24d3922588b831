Kyllini-LDPC LLR generator
==========================

The LLR generator ``kyl_llr_gen`` turns the sense-buffer slots of a soft launch into channel LLRs
and streams them to a soft core, one block column of 256 lanes per cycle. It reads the job's one
slot (one-sense load) or three slots (soft attempt) through port 2 of the sense buffer, maps every
read bit or bit triple through the job's LLR map and sends columns 0 to nb − 1 in order. It runs one
load at a time, serves host loads first, and hands back to the job table every launch that is
dropped or whose load is cancelled. Its ports are those of Kyllini-LDPC units, section Soft pool,
and its place in the start bound of an escalated host job is given in Kyllini-LDPC soft pool,
section Start bound.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``kyl_llr_gen``
     - ports, load settings, read issue and credits, word buffers, cancel sequence
   * - ``kyl_llr_gen_queue``
     - launch entries, host-first choice, job marks, cancel decode, return port, ``pending``
   * - ``kyl_llr_gen_lanes``
     - column count, Z-bit pick from the buffered words, LLR map, column output register

Launches
--------

A launch is taken in the cycle it is offered. The generator keeps one entry per core and context,
four in all. A context holds at most one launch, so the entry of a new launch is always empty, and
``launch_ready`` is a flop that is low only in reset. A launch that names a context whose entry is
still busy is an error, which an assertion reports, and it is not stored. The entries form the host queue and the background queue:
each entry carries the launch's ``host`` bit, its arrival order among the entries and whether its
load is kept (section Cancels and returns). A cancel request names a core and context, so it finds
its entry directly.

When no load runs, the oldest queued host launch starts, or the oldest background launch when no
host launch is queued. At the start the generator latches the launch, the header
``prof_hdr[profile][bank]`` (Z and nb) and the map ``llr_map[llr_bank][llr_map]``, so the load
does not follow later table writes. ``load_desc`` is built from the launch (``slot`` is
``slots[0]``) and held until the next load starts, as are ``load_ctx`` and the target core.

Reads and buffering
-------------------

A one-sense load reads words 0 to W − 1 of ``slots[0]``, where W = ``beats_of(hdr0)`` =
ceil(nb · Z / 512). A soft attempt reads word w of ``slots[0]``, ``slots[1]`` and ``slots[2]`` in
that order before word w + 1, 3 · W reads in all. Each sensing has its own word buffer
(``kyl_fifo``, four words of 512 bits). Read data returns in read order without backpressure, three
or more cycles after acceptance, so each word is steered to the buffer of the sensing that comes
next in the load's rotation of sensings. A read is offered only while the credit count, the reads
accepted and not yet consumed, is below the buffer space: four words for a one-sense load and
twelve for a soft attempt. Because the three sensings are read in rotation, twelve credits never
put more than four words into one buffer.

Bit i of the codeword is bit i mod 512 of word i / 512 and lane i mod Z of block column i / Z, so a
word holds 512 / Z whole columns. Column c takes the Z bits at offset (c mod (512 / Z)) · Z of the
head words, and the head words are consumed with the last column of the word or with column nb − 1.

Lanes
-----

Lane l of a column below Z takes ``one_sense[b0]`` of the map for a one-sense load and
``three_sense[b0 + 2·b1 + 4·b2]`` for a soft attempt, where b0 is the lane's bit of sense 0. Lanes
at and above Z are zero. The 5-bit values are passed as they are stored.

Pipeline
--------

Cycle L is the launch handshake of a load that finds the generator idle and the sense-buffer port
free.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - L + 1
     - the launch is in its entry and ``pending`` is high, the host-first choice starts it, and the
       header, map and descriptor are latched
   * - L + 2
     - first read offered to the sense buffer
   * - L + 3 to L + 5
     - sense-buffer read, with the data returning in L + 5 into its word buffer
   * - L + 6
     - word at the buffer head, Z-bit pick of column 0 from each sensing
   * - L + 7
     - picked bits registered (stage A), map lookup and lane mask
   * - L + 8
     - column 0 offered to the core from the output register (stage B)

A soft attempt offers its first column in L + 10, once the third sensing of word 0 is in.

Column 0 is picked only in a cycle in which ``load_ready`` of the load's core is high. The soft
core's ready flop answers for ``load_ctx`` whether or not a column is offered, so a context that
cannot open a load yet, because its cache has a fill outstanding, is offered nothing and the load
waits with its words buffered. The later columns are picked whatever ``load_ready`` shows. Both
stages hold their data while the next one is full, so ``load_ready`` may stay low for any number of
cycles without loss. ``load_valid`` of each core leaves a flop of stage B. ``load_ready`` reaches the
word-buffer pops in the same cycle.

Load times
----------

From the launch handshake to the core taking the last column, with ``load_ready`` always high and
every read accepted when offered and returned after three cycles, a one-sense load takes
max(nb, W) + 7 cycles and a soft attempt max(nb + 9, 3 · W + 8) cycles. A one-sense load streams one column per cycle from its first column
to its last, and a soft attempt at Z = 256 takes one sense-buffer word per cycle.

.. list-table::
   :header-rows: 1

   * - Profile
     - One-sense load
     - Soft attempt
   * - production (Z = 256, nb = 152, W = 76)
     - 159
     - 236
   * - Z = 128 (nb = 152, W = 38)
     - 159
     - 161
   * - Z = 64 (nb = 152, W = 19)
     - 159
     - 161

A host load that must first cancel or put back a background load takes up to 6 more cycles: 165 and
242 cycles were measured on the production profile. A host load that finds a host load streaming
waits for it to end, and one that finds an opened kept background load waits for the rest of that
load. The rest of one opened background load is thus the longest that a host load waits behind
background work. It is longest when the host launch is taken in the cycle in which the kept load
picks column 0: behind a kept soft attempt of the production profile a host load then takes 228
cycles more than alone, 387 cycles for one sensing and 464 for the soft attempt. A cycle in which a
read waits for its bank, because ingest or another reader has it, delays a soft attempt at Z = 256
by that cycle. A one-sense load at Z = 256 reads one word per two columns, so its buffer absorbs
such waits.

Combining loads
---------------

Combining loads belong to cross-page parity, which is specified and not yet in ``kyl_top`` or in
this unit. The launch of a combine job carries ``par_acc``, ``read_lost`` and its bound weight, and
is latched with the rest of the launch at the start of the load, so a reload after a cancel or a
drain uses the same weight.

A combining load reads word w of the accumulator through ``rd_valid``, ``rd_acc`` and ``rd_word``
of ``kyl_parity`` beside the slot words of word w. The accumulator word returns two cycles after
the request without backpressure, into a fourth word buffer of four words with a credit count of its
own, and is used with the slot words of the same codeword word. A load whose read is lost reads
no slot and takes every channel LLR as 0.

The map lookup is followed by one added stage, which adds the weight for an accumulator bit of 0 and
subtracts it for a bit of 1, and saturates to −15 to 15, as the interface document gives under
Combine jobs. Lanes at and above Z stay zero. The stage takes no cycle per column, so a combining
load takes one cycle more than the soft attempt of Load times, and a lost-read load one cycle more
than a one-sense load, because its accumulator reads are issued on the timing of slot reads.

Cancels and returns
-------------------

A load is opened from the cycle after its column 0 is picked (section Pipeline) in a cycle in which
no cancel begins. The column is offered two cycles after the pick, so a host launch taken in cycle
H finds the load opened exactly when the load offered a column in H + 2 or earlier. When a host
launch is queued while a background load runs, the generator acts on that load as follows.

.. list-table::
   :header-rows: 1

   * - Background load
     - Action
   * - not opened, kept or not
     - put back in the queue
   * - opened, not kept
     - cancelled and returned, at any point before the core takes its last column
   * - opened and kept
     - none, the host load waits for it to end

The scheduler's ``cancel_req_valid`` with ``cancel_req_core`` and ``cancel_req_ctx`` drops a queued
launch of that context or cancels its load, kept or not and opened or not. A request for a context
that holds no launch, or whose launch is already being cancelled or returned, is ignored, so
repeated requests are harmless.

A cancelled load stops offering reads and columns, and so does a load being put back. A read or a
column already offered stays offered until it is taken, because the sense buffer and the soft core
both rely on a held request. Data of the load that is still in flight is drained from the word
buffers, and a column 0 picked in the cycle in which the cancel begins is discarded with them. If
the column that the core takes after the cancel is the last one, the load has completed and nothing
is cancelled. Once nothing of the load is in flight, buffered or offered, the generator pulses
``cancel_valid[core]`` with ``cancel_ctx`` for one cycle, if the core took at least one column, and
the next load can start in the cycle of the pulse. A core that took no column has nothing to
invalidate and gets no pulse. A dropped queued launch gets no pulse either.

The job is then offered on ``return_valid`` with ``return_data`` (``job``, ``suspended`` zero). The
return is offered no earlier than the cycle after the cancel pulse, so the core has invalidated the
context before the job table sees the job again. Returns leave one at a time through an output
register, lowest core and context first.

A put-back drains the load as a cancel does, and in the cycle in which the drain ends the entry
becomes queued again with its launch, its arrival order and its kept flag. No cancel pulse and no
return are sent, and ``pending`` stays high. The next load starts in the following cycle by the
host-first, oldest-first choice, so the load put back starts again from its first read once no host
launch is queued and no older background launch waits. A load can be put back any number of times.
A cancel request for the context that comes while the load runs, up to the cycle in which the drain
ends, makes it a cancelled load instead, which is returned without a pulse. A request in a later
cycle finds the launch queued and drops it. A host launch that is dropped in the cycle after its
handshake acts on no background load. With every read accepted when offered and returned after
three cycles, a host load behind a put-back starts at most 6 cycles later than it would alone.

The generator holds a mark for every job id, and every mark is clear after reset. The mark of a job
is set when a background load of it ends cancelled and returned, for a host launch or by a cancel
request, and cleared when the core takes the last column of a load of it, host or background. A load
starts in the cycle before its first read is offered, so a launch dropped while queued started no
load and leaves the mark as it is, and so does a put-back. The mark is set before the job is
returned. A launch takes the mark of its job when it arrives, and the load of a background launch
that found the mark set is kept. A host launch can only put back a kept load, so a job is cancelled
for a host launch at most once between two finished loads of it. A mark outlives a job that ends
without finishing a load, such as an aborted or a drained one, so the next job of that id keeps its
first background load. This is harmless, because a kept load delays a host load by at most the rest
of one opened load (section Load times).

``pending[c][k]`` is high from the cycle after the launch handshake until the entry is empty again:
it falls in the cycle after the core takes the last column, or in the cycle after the return
handshake, and a put-back leaves it high. The context therefore stays reserved until its job is
back in the table.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Function
   * - ``launch_valid``, ``launch_ready``, ``launch``
     - in, out, in
     - ``kyl_soft_launch_t``
     - soft launch from the job table
   * - ``return_valid``, ``return_ready``, ``return_data``
     - out, in, out
     - ``kyl_soft_return_t``
     - job of a dropped launch or a cancelled load, to the job table
   * - ``cancel_req_valid``, ``cancel_req_core``, ``cancel_req_ctx``
     - in
     - ``soft_idx_t``, ``ctx_idx_t``
     - cancel request from the scheduler
   * - ``pending``
     - out
     - ``[2][2]`` (core, context)
     - a launch is held for that context
   * - ``prof_hdr``
     - in
     - ``kyl_prof_hdr_t [4][2]``
     - profile headers, Z and nb
   * - ``llr_map``
     - in
     - ``kyl_llr_map_t [2][8]``
     - LLR maps by bank and index
   * - ``sb_req_valid``, ``sb_req_ready``, ``sb_req``
     - out, in, out
     - ``kyl_sb_req_t``
     - reads on port 2 of the sense buffer, ``write`` zero
   * - ``sb_rsp_valid``, ``sb_rsp_data``
     - in
     - ``beat_t``
     - read data, in read order, three or more cycles after acceptance
   * - ``load_valid[2]``, ``load_ready[2]``
     - out, in
     -
     - column handshake per soft core
   * - ``load_ctx``, ``load_column``, ``load_llr``, ``load_last``, ``load_desc``
     - out
     - ``ctx_idx_t``, 8 bits, 256 × 5 bits, 1 bit, ``kyl_soft_load_t``
     - column shared by both cores
   * - ``cancel_valid[2]``, ``cancel_ctx``
     - out
     - ``ctx_idx_t``
     - cancel pulse per soft core, context shared

The launch, return, sense-buffer request and load descriptor types are type parameters
(``launch_t``, ``return_t``, ``sb_req_t``, ``load_t``). In reset ``launch_ready`` is low and no
valid output is high. ``launch_ready``, ``pending``, ``load_valid`` and ``return_valid`` leave flops.

Checks
------

The assertions of the three modules check that every offered launch is taken, that the read
request, every offered column and the return hold while they wait, that read data comes only for a
read in flight and finds room in its buffer, that ``pending`` follows the entries, that the credit count equals the words in
flight and buffered and never exceeds the buffer space, that at most one entry is loading, that
columns come in order with ``load_last`` on column nb − 1, and that a cancelled context gets no
column until its next launch. A load cancelled before it opened must offer no column, and a
cancel must end with the core having taken a column exactly when the load was opened. A put-back
must be of a background load, leave its entry queued and every mark unchanged. For the marks they
check that a kept load is cancelled and returned only after a cancel request for it, that a mark is
set by a background load that ends cancelled and returned, cleared by a finished load and changed
by nothing else, that a launch takes the mark of its job, and that no launch of a job arrives in the
cycle in which a load of that job ends.

Implementation
--------------

``make synth UNIT=kyl_llr_gen FILELIST=dv/tests/llr_gen/llr_gen.f`` meets the 2.5 ns clock at the
slow corner with 254 ps to spare, by the synthesis tool's layout estimate, with 46,762 cells,
10,628 of them registers, and an area of 6,804 µm². The word buffers (three of 4 × 512 bits), the
two column stages and the 128 job marks are flops. The longest path runs from ``cancel_req_ctx``
through the choice of the next load and its profile header to ``last_word``. The timing report of
the same run, with the ports' fifth of the period outside, misses by 16 ps on two bits of
``last_word``, which the unit's layout meets with 599 ps to spare.

Verification
------------

The unit testbench ``dv/tests/llr_gen`` (``make test SUITES=llr_gen``) drives launches and cancel
requests, models the sense-buffer port with its three-cycle latency, random waits for acceptance
and random extra cycles of latency in read order, and both cores' ``load_ready`` with random stalls
and long holds at column 0. It checks every column against a
mapping written in Python from the rules above, every descriptor, the hold rules, the cancel and
return order, host-first order, the marks and the kept loads, the put-back of a load that offered
no column by the second cycle after a host launch, ``pending`` in every cycle and the load times of
the table. Directed tests hold a core's ``load_ready`` low at column 0 while host launches arrive,
send cancel requests during a put-back and take host launches at every cycle of a load's opening. It runs with the default simulator and with Verilator.
