Kyllini-LDPC soft core
======================

The soft core ``kyl_soft_core`` decodes by layered offset min-sum with 256 lanes, one circulant per
cycle in soft-list order, exactly as Kyllini-LDPC algorithms defines it in its section Soft decoder.
It holds two contexts, each with its own posteriors, messages and schedule cache, so one context
can load while the other decodes and a switch between them at a preemption point costs no cycle.
The ports are those of Kyllini-LDPC units, section Soft pool, and the context rules those of
Kyllini-LDPC soft pool, section Contexts.

The core runs one pass at a time. A pass is either an iteration of a context or the count pass that
follows the last iteration of a failed decode. A pass issues every circulant of the soft list in
order, and the next pass starts only once the last write-back of the previous one has landed. The
end of every pass is therefore a preemption point, and the state of a suspended context is
complete in its own memories.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``kyl_soft_core``
     - ports, load acceptance, message memories, output header
   * - ``kyl_soft_ctx``
     - context states, pass sequencing, stop rule, switch, yield and cancel, suspended counts,
       result and return
   * - ``kyl_soft_cache``
     - schedule caches of both contexts: tags, header words, first two list words, soft list
   * - ``kyl_soft_issue``
     - list walk, layer position, column scoreboard, layer-close hold
   * - ``kyl_soft_check``
     - old message, q, min-finder, layer record, syndrome of the kept word and the count of the
       count pass
   * - ``kyl_soft_qbuf``
     - q buffer between the check and update stages
   * - ``kyl_soft_update``
     - new message, posterior write-back
   * - ``kyl_soft_post``
     - posterior memories and decision banks of both contexts
   * - ``kyl_soft_unload``
     - output stream of the decisions
   * - ``kyl_soft_rotate``
     - 256-lane barrel rotator modulo Z, of 7-bit posteriors or of 1-bit decisions
   * - ``kyl_soft_pkg``
     - sizes and types of the core

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Instances per core
   * - Posteriors
     - ``kyl_ram_2p``, 160 columns of 64 × 7 bits
     - 8, four lane groups per context
   * - Decisions
     - ``kyl_ram_2p``, 80 × 256 bits, even and odd columns apart
     - 8, two banks per context
   * - Edge signs
     - ``kyl_ram_2p``, 2 × 1,024 edges of 256 bits
     - 1
   * - Layer records
     - ``kyl_ram_2p``, 2 × 32 layers of 256 × 18 bits
     - 1
   * - Soft list
     - ``kyl_ram_2p``, 2 × 256 words of four 17-bit entries
     - 1
   * - Q buffer
     - ``kyl_ram_2p``, 256 entries of 64 × 7 bits, and 256 entries of 34 bits
     - 4 and 1
   * - Header and first two list words
     - flops
     - 2

Each context owns the upper or lower half of the shared arrays (edge signs, layer records, soft
list), addressed by the context number in the top address bit. The posteriors and decisions are
separate per context, because a load of one context writes them while the other context decodes.
A layer record holds, per check lane, the two smallest magnitudes after the offset,
max(m1 − ms_offset, 0) and max(m2 − ms_offset, 0), and the position of m1 within the layer. The
magnitudes take 5 bits, because the magnitude of Q is capped at 31 before the min-finder, and the
position 8 bits. The edge signs hold the sign of every message. A message is rebuilt from these as
sign · (position = m1 position ? second : first).

Each context has two decision banks. A load writes the signs of its channel LLRs into both.
Iteration t writes the decisions x = (P < 0) of every posterior it writes back into bank t mod 2,
so that bank holds x_t when the iteration ends, and a column that no circulant covers keeps the
sign of its channel LLR in both banks. The next pass reads the kept word from that bank while it
writes the other one.

Pipeline
--------

The issue stage (I) holds the next list entry. The check stages follow it without stalls, and the
update stages start when a layer closes.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - I
     - scoreboard and layer-close checks; posterior and kept-decision read of the column,
       edge-sign read, and the layer record read at the first circulant of a layer, all of them
       also while the entry is held
   * - S1
     - memory data registered; the old layer record is taken at the first circulant
   * - S2
     - rotation of the posteriors and of the kept decisions into check order; old message from
       the record, the position and the edge sign
   * - S3
     - q = sat7(P − R_old), or P itself when P = ±63; magnitude of q capped at 31; sign of q
   * - S4
     - min-finder and parity of the kept word; q into the q buffer
   * - S5
     - at the layer's last circulant: record after the offset into flops, syndrome check of the
       kept word, first population count of the count pass
   * - S6
     - layer record write; sum of the count pass
   * - W0
     - q buffer read, one circulant per cycle in layer order, starting in the S5 cycle
   * - W1
     - q buffer data registered
   * - W2
     - new message and P = sat7(q + R_new) in check order
   * - W3
     - rotation back to column order; edge-sign write; write controls of the posterior and
       decision memories registered
   * - W4
     - posterior write, and decision write into the bank of the iteration; the column's scoreboard
       bit clears

Lanes at and above Z are copied from the low Z lanes before every rotation, so a rotation by the
shift is a rotation modulo Z, and the syndrome and count checks mask them. The first
iteration after a load forces R_old to 0, and the count pass neither subtracts messages nor writes
anything.

Hazards
-------

A column read by a layer is marked pending at issue and cleared by its write-back in W4. The issue
stage holds a circulant whose column is pending from an earlier layer, so the read happens at the
earliest in the cycle after the write and never sees stale data. Columns that the current layer
has already read do not hold the issue, so a list that repeats a column within a layer gives an
undefined result but never hangs. The set of these columns is started afresh when a layer's first
circulant issues, so the first circulant is held by every pending column, those of the layer just
before included. This matters when a layer starts with a column that the layer before it has read
late, as around a layer of one circulant. The scoreboard has a bit for each of the 256 column
numbers.

In simulation the core also counts the write-backs in flight per column, apart from the scoreboard,
and an assertion fails on a read of a column while a write-back of it from an earlier layer is
pending.

The update stage holds the record of one layer, read by W2 of each of its circulants. The last
circulant of a layer of degree d therefore issues at the earliest d + 1 cycles after the last
circulant of the previous layer, so that its record is written after the previous layer's last W2.
This costs one cycle at a layer boundary when a layer is not longer than the one before it.

A layer that reaches 192 circulants is closed there, so the q buffer of 256 entries always holds a
whole layer and the circulants issued behind it. Layer numbers wrap at 32, and a soft count of
zero or above 1,024 is outside the contract. None of these arise from a list that a commit accepts.

Memory controls
---------------

The posterior and q buffer memories are split into groups of 64 lanes. Each of these groups, each
decision memory and the circulant memory of the q buffer take their write controls from registers
of their own, and in the q buffer their read controls too. These registers end in ``_copy``.
Synthesis must keep them apart from their equal twins, because one shared register would again
drive every macro of the memory.

.. list-table::
   :header-rows: 1

   * - Group
     - Macros
     - Registered controls
   * - posterior lane group (64 lanes of one context)
     - 14
     - write enable, column, load select
   * - decision memory (one bank and half of one context)
     - 4
     - write enable, column pair, load select
   * - q buffer lane group (64 lanes)
     - 14
     - push, pop, write and read addresses
   * - q buffer circulant memory
     - 2
     - push, pop, write and read addresses

The write-back computes the controls in W3 from the column and registers them into W4, so its
write keeps its cycle. The check stage announces a push in S3 and the update stage a pop one cycle
before W0. The q buffer counters and their copies load the same next address, so the counters
themselves drive only the copies.

A load beat is registered with its controls and written one cycle after it is accepted. The
context becomes loaded in the cycle after its last beat and can start in that cycle, and its first
read comes in the cycle after the start, so it follows the write of the last column. The last beat
of a cancelled load is still written. It lands before any beat of the next load of that context,
which rewrites every column before the context runs.

The posterior, kept-decision and edge-sign memories of the running context are read in every cycle
in which the issue stage holds an entry, and the layer records whenever that entry opens a layer.
Only the data of an issued read are taken. These read enables therefore depend on registers only,
and the scoreboard lookup stays off them. A posterior group leaves out the read when it writes the
same column in that cycle, because the register file returns undefined data for such a read. An
issued read never meets this case, because the scoreboard holds it. The edge sign and layer record
of a held entry are written only after the entry has issued, so their reads need no such check.

Passes and stop rule
--------------------

Iteration t + 1 checks the word x_t kept by iteration t (x_0 after a load), one layer at a time.
The core tests the outcome once the pass has drained:

* When no layer of x_t failed its check, the decode ends with success. The core streams x_t from
  the kept bank and reports t + 1 as its iteration count.
* When the iteration was the last of the budget B, the count pass follows. It reads x_B from the
  bank of that iteration and adds up its unsatisfied checks, one population count per layer.
* Otherwise the context goes on with its next iteration, or is suspended when a switch or yield is
  waiting.

The count pass ends the decode. With a weight of zero the decode succeeds with x_B and reports the
budget as its iteration count. Otherwise the core returns ``kyl_dec_result_t`` with the budget and
the weight. A successful decode streams all ceil(N / 512) words of the delivered bank with
``out_hdr``, decoder soft. A word is built from pairs of columns read from the even and odd
memories of that bank, one pair per cycle, so a word takes one cycle at Z = 256, two at 128 and four
at 64. Bits past N, and the odd column of the last pair when nb is odd, leave as zeros. The output
queue holds four words.

Contexts
--------

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - free
     - no job, a load may start
   * - loading
     - between the first and the last beat of a load
   * - loaded
     - channel LLRs in place, not yet run, iteration count 0
   * - running
     - its pass is in the pipeline
   * - suspended
     - stopped at a preemption point with its messages and iteration count
   * - unloading
     - streaming its output, offering its result, or handing its job back

A load opens with a beat for a free context at column 0 when the context's cache has no fill
outstanding, and then takes a beat per cycle. The first beat sets the tag of the
cache, and a fill is requested when the tag differs, with ``host`` from ``load_desc``. Each context
requests on its own line of the fill bus once its cache waits for a fill, also while
the other context's request waits or its fill streams, so the profile store's host-first grant
applies to a host context's fill from its request on (Kyllini-LDPC configuration path, section
Fill bus). The core keeps one fill open at a time, the one last answered on either line, and the
answer of the next can come in the cycle of the open fill's last word. A context that is freed
while its request is still unanswered drops the request, and its cache is empty two cycles later,
so a host load placed in that context opens then and requests its own fill. A fill that was
answered before the context was freed streams into the cache to its end. A loaded context runs
only with a complete cache.

When no context runs, the core starts a loaded or suspended context on its own, a host context
first and context 0 on a tie. When both contexts hold host work, the one whose load began first
starts first, and the core waits for its load and cache fill even when the other context could
start sooner. ``switch_valid`` names the context that must run next. It takes effect
at the next preemption point of the running context, or at once when none runs, and until its target
has started no other context starts. A switch to a context that is still loading therefore leaves
the core waiting for that load, as the soft-pool rules ask. A switch naming the running context
withdraws an earlier one, and a switch naming a context that is unloading is dropped. The core sees
a pass drained two cycles after its last write-back and starts the next pass in that cycle. A
switch starts the other context in the same cycle in which the running one would have started its
next pass, so it costs no cycle.

A switch naming a free context stands for a host job placed there whose load has not begun. While
the request of the previous cycle named a free context, the core starts no background context on
its own, and a running background context is suspended at its next preemption point, as for a
target that is loading. Host contexts run as they would without the request. The hold ends one
cycle after the requests stop naming the free context, as they do when the placed job is cancelled
by a drain or an abort, so a background context can start in the second cycle after the last such
request and shows as running in the third.

A switch can name a context of either class, and the target is taken from the last request before
the preemption point. The scheduler uses this to alternate a protected core between its host and
background contexts, and it withdraws a switch it no longer wants by naming the running context
(Kyllini-LDPC soft pool, section Choice at a preemption point). A host context suspended by such a
switch keeps its messages and iteration count and resumes bit-exactly, as a background one does,
and its suspended cycles are counted in the same way. The core itself makes no choice by credit:
without a switch it goes on with the running context, and when none runs it starts a host context
first.

``yield_valid`` stops a running context at its next preemption point, and a loaded or suspended one
at once, and offers its job on ``return_data``. A yield of a loading context takes effect when the
load ends. A yield whose ``yield_valid`` is high in the cycle in which the core sees a pass drained,
the cycle before ``iteration_done``, meets the preemption point at the end of that pass. A decode
whose kept word passes its check at that preemption point reports its success instead, and the
yield is dropped. The start of the count pass is a preemption point like any
other, so a yield that meets it hands the job back without running the count pass. A yield that
arrives while the count pass runs is dropped, and the decode ends with its result or output.
``cancel_valid`` frees a loading, loaded or suspended context in the next cycle. A cancelled load
must not send further beats, because the next beat for that context opens a new load.

A yield of the running context and a switch to the other one can meet at the same preemption point.
The yielded job is then handed back, and the switch target starts in that cycle, or the core waits
for it while it loads. Control inputs are taken in every cycle in which they are valid. A yield is
taken only by a context that holds a job (loading, loaded, running or suspended), so a yield held
on after the hand-back has no effect while the context is unloading or free, and a switch repeated
after its target has started has none either. The core has no drain input. A draining core
loads every launch already dispatched to it, and the scheduler yields or cancels the contexts that
must leave.

Each context counts the cycles it spends suspended, from zero at the first beat of its load,
saturating at 2^32 − 1. The count goes out with the context's result, returned job or output, in
``result.suspended``, ``return_data.suspended`` and ``out_hdr.suspended``.

A context becomes free with its last output word, or when its result or returned job is taken.
``ctx_job`` and ``ctx_host`` show the descriptor of the last load of each context, and are zero
after reset. ``iteration_done`` pulses once per iteration, in the cycle after the core has seen its
pass drained, with ``iteration_host`` from the context that ran it. ``idle`` is high while both
contexts are free.

Cycle counts
------------

A pass issues its first circulant at the earliest in the cycle after its start. Its last write-back
comes d + 8 cycles after the last circulant of its last layer issues, where d is the degree of that
layer, because the layer closes in S5 and W0 reads its circulants in layer order from then on. The
core sees the pass drained two cycles after that write-back and starts the next pass in that cycle,
and ``iteration_done`` pulses one cycle later. An iteration thus takes its soft count, plus the
scoreboard and layer-close stalls, plus d + 10 cycles of drain from one start to the next. The count
pass has no stalls and costs its soft count plus 10 cycles from its start to the result. A load
takes nb cycles and a cache fill 2 + ceil(soft_count / 4) words.

Cycles are counted from the start of a pass, which is cycle 0. Let layer k have degree d_k, and
let its last circulant issue in cycle L_k. Its circulant at position p is written back in W4 of
cycle L_k + 9 + p, so every scoreboard bit that layer k set has cleared when cycle L_k + d_k + 9
begins. The write-backs of the layers before it end earlier, because the layer-close rule keeps L_k
at least d_(k−1) + 1 cycles after L_(k−1). The same rule lets the last circulant of layer k + 1
issue from cycle L_k + d_k + 1 on. From cycle L_k + d_k + 9 on no
rule holds a circulant of layer k + 1, which therefore ends by

   L_(k+1) ≤ L_k + d_k + 8 + d_(k+1).

The first layer meets no pending column and issues without a stall, so L_1 ≤ d_1. For a soft list of C circulants in n layers, with largest degree D, the last circulant issues
within

   L_n ≤ C + (d_1 + 8) + … + (d_(n−1) + 8) ≤ C + (n − 1) · (D + 8)

cycles of the start, and ``iteration_done`` pulses within

   T_it ≤ C + n · (D + 8) + 3

cycles of the start. The stalls of a pass are thus at most (n − 1) · (D + 8) cycles. The bound is
reached by a list whose layers all have degree D and each open with the column of the circulant that
closed the layer before. In every simulation the issue stage checks the first bound and the core
checks the second, each with C, n and D counted from the pass's own list, and the formal proof
``soft_pass`` proves both (Kyllini-LDPC formal proofs).

.. list-table::
   :header-rows: 1

   * - Profile
     - Circulants
     - Layers
     - Largest degree
     - Scoreboard stalls
     - Layer-close stalls
     - Drain
     - Iteration
     - Bound to ``iteration_done``
   * - production (Z = 256, 18 × 152)
     - 573
     - 18
     - 33
     - 35
     - 9
     - 42
     - 659
     - 1,314
   * - z128
     - 573
     - 18
     - 32
     - 42
     - 7
     - 41
     - 663
     - 1,296
   * - z64
     - 573
     - 18
     - 32
     - 32
     - 10
     - 42
     - 657
     - 1,296

The stalls, drain and iteration are measured in simulation, the iteration from one start to the
next, so each pass pulses ``iteration_done`` one cycle later (660, 664 and 658 cycles after its
start). Every measured figure is within its bound, and the measured stalls (44, 49 and 42 cycles)
are far below the bound of 697 and 680 cycles. The registered memory controls of the section Memory
controls leave every figure of the table unchanged.

The bound of the production profile, 1,314 cycles, does not stay under the 760 cycles that the
start bound of the soft pool takes for T_it. That start bound rests on the measured iteration of
the production list and not on a bound that the design guarantees for it. A suspended context that
resumes keeps the same figure, so a host job placed beside a background context starts within 661
cycles of the switch request on the production profile, when its load and fill are done by then.

Implementation
--------------

``make synth UNIT=kyl_soft_core FILELIST=rtl/kyl_soft_core.f`` meets the 2.5 ns clock at the slow
corner, with 250 ps of the period kept for layout wires, with 148 ps to spare by the synthesis
estimate. It gives 207,232 cells, 35,839 of them registers, and 346 register-file macros. The
longest path runs from the held list entry through the scoreboard lookup into the pending bits of
the issue stage. The lane mask of the syndrome and count checks is registered, so the pass's Z does
not reach the population count of the count pass.

The path report of the same run takes the clock as ideal and wires by fan-out, and leaves out the
buffers that layout will add. Its worst endpoint has 129 ps to spare. The worst path into each
kind of macro pin that a memory control drives is listed below from an earlier run, before the
context unit's hold for a placed host context, and was not measured again.

.. list-table::
   :header-rows: 1

   * - Macro pins
     - Driven from
     - Slack (ps)
   * - soft list read enable
     - issue stage, at a word crossing
     - +577
   * - posterior read enable
     - group column copy, against the issue column
     - +987
   * - decision read address
     - output stream context
     - +1,265
   * - edge-sign read enable
     - issue stage
     - +1,467
   * - posterior write address
     - group column copy
     - +1,548
   * - q buffer read and write addresses
     - group address copies
     - +1,563
   * - layer record read enable
     - issue stage
     - +1,716
   * - posterior write enable
     - group enable and column copies
     - +1,765
   * - decision write enable
     - group enable copy
     - +1,910
