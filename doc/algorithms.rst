Kyllini-LDPC algorithms
=======================

This document defines the arithmetic of the block exactly enough for a bit-exact model. Field names
are those of the package ``kyl_pkg``.

Codes and data layout
---------------------

A profile describes a quasi-cyclic code with circulant size Z (64, 128 or 256), mb block rows and
nb block columns, so N = nb · Z bits and M = mb · Z checks. Block (i, j) with shift k is the Z × Z
identity rotated so that check i·Z + r covers bit j·Z + ((r + k) mod Z). Equivalently, bit j·Z + c
is covered by check i·Z + ((c − k) mod Z).

Codeword bit n is lane n mod Z of block column n / Z. The first kb · Z bits are information bits.
Byte b of the information part is bits 8b to 8b + 7, least significant bit first. The user bytes
come first, then the metadata bytes, then the CRC-32 of both in four bytes, least significant byte
first, then zero bits up to kb · Z. The CRC-32 is the one of zlib (reflected polynomial 0xEDB88320,
initial value and final XOR 0xFFFFFFFF).

Sense data in a slot uses the same order: codeword bit 512·w + i is bit i of slot word w, and a slot
holds ceil(N / 512) words. Bits of the last word past N are ignored.

Profile header
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``z_sel``
     - 0 for Z = 64, 1 for 128, 2 for 256
   * - ``mb``, ``nb``, ``kb``
     - block rows, block columns, information block columns
   * - ``soft_count``
     - circulants in the soft list
   * - ``hard_words``
     - words in the hard list
   * - ``user_bytes``, ``meta_bytes``
     - bytes of user data and metadata
   * - ``ms_offset``
     - min-sum offset
   * - ``bf_weight``
     - channel weight of the bit-flipping energy
   * - ``sweep_limit``
     - bit-flipping sweeps, 1 to 16
   * - ``thresholds``
     - eight 4-bit flip thresholds; sweep s uses entry min(s, 7)

The soft list has one entry per circulant in layer order: block column, shift and a flag on the last
circulant of each layer (block row). Four entries share a store word, entry 0 first; unused entries
of the last word are zero. The hard list has one word per block column in column order, holding up
to four (row, shift) pairs with their valid bits, the column number, and a flag on the last word of
the column. A column of weight w takes ceil(w / 4) consecutive words, all but the last with
``last_of_column`` clear. Every block column has at least one word. The hardware does not check or
sort the lists; a list that breaks these rules decodes to an undefined result but never hangs.

Hard decoder
------------

The hard core decodes by weighted bit flipping. Its inputs are the read bits y of the sense-0 slot
and the profile. Its state is the decision vector x, initially y, and the syndrome s = H·x over
GF(2), with M bits.

Steps
~~~~~

The decoder walks the hard list word by word, sweep after sweep without a gap, and each word is one
step. Let W be the number of hard-list words and g = s·W + t the step of word t in sweep s.

At step g, for each valid pair (i, k) of the word and each lane c, the unsatisfied count of bit
j·Z + c (j the word's column) grows by the syndrome bit i·Z + ((c − k) mod Z) as read at step g.
At the column's last word the energy of each lane is

   e = u + bf_weight · (x[j·Z + c] ≠ y[j·Z + c])

where u is the unsatisfied count over all the column's words, and the bit flips when e ≥ T[s], with
T[s] the threshold of the sweep. A flip inverts x at once. The count saturates at 15.

The flips of a column reach the syndrome one word at a time. Let K be the number of words of the
longest column in the list, counted as the longest run of consecutive words that ends at a word with
``last_of_column`` set or at the end of the list, at least 1 and at most 5. The landing delay is
E = D + K − 1, with D = 6 (``HARD_D``). Each word of the column carries the column's flips to its
own pairs: a flip of bit j·Z + c inverts, for each valid pair (i, k) of the word of step g, the
syndrome bit i·Z + ((c − k) mod Z) at step g + E. Step g reads the syndrome with the words of every
step up to g − E landed, and of no later step. A column decided at step d therefore starts to land
at step d + D at the earliest and has fully landed at step d + E. On a list whose columns all fit
in one word, E = D.

Stop rule
~~~~~~~~~

Before the words of step g are read, the decoder stops with success when the syndrome as read at
step g is all zero and no flip decided at a step d > g − E is still on its way. A zero syndrome with
a flip still pending is not a success, and decoding goes on. The syndrome is built before step 0
and the check is made there too, so a codeword read without error succeeds with 0 sweeps.

After the last step of the last sweep, the pending flips are applied. The decoder then succeeds if
the syndrome is zero and fails otherwise. On failure it reports the exact number of unsatisfied
checks of x. On success it reports x, which then satisfies every check.

The reported sweep count is 0 for a stop before step 0, s + 1 for a stop before step g > 0 with
s = floor(g / W), and ``sweep_limit`` at the limit. A stop before the first step of sweep s > 0
therefore reports s + 1.

Reference form
~~~~~~~~~~~~~~

.. code-block:: python

   x = y.copy(); s = H @ x % 2; pending = []          # (due step, flips, pairs, last word)
   E = D + K - 1
   g = 0; column = []
   for sweep in range(sweep_limit):
       u = zeros(Z)
       for word in hard_list:
           for due, f, pairs, last in [p for p in pending if p[0] == g]:
               flip_syndrome(s, f, pairs); pending.remove((due, f, pairs, last))
           if not s.any() and not any(last and f.any() for _, f, _, last in pending):
               return SUCCESS, x, (0 if g == 0 else sweep + 1)
           column.append((g, word.pairs))
           for row, shift in word.pairs:
               u += rotate(s[row], shift)           # lane c reads s[row][(c - shift) % Z]
           if word.last_of_column:
               e = minimum(u, 15) + bf_weight * (x[col] != y[col])
               f = e >= T[min(sweep, 7)]
               x[col] ^= f; u = zeros(Z)
               for step, pairs in column:
                   pending.append((step + E, f, pairs, step == g))
               column = []
           g += 1
   apply every pending flip
   return (SUCCESS if not s.any() else FAILURE), x, sweep_limit, s.sum()

Timing
~~~~~~

The core builds the syndrome of a codeword into a second syndrome set while the codeword loads, one
hard-list word per cycle, and copies it into the decode's set when the decode starts. The decode then
runs the steps at one word per cycle and lands one word of flips per cycle. The flip pipeline never
stalls, so once the build has ended a decode costs one cycle per step run and a pipeline fill of at
most E + 3 cycles. On an idle core a
decode starts max(1, W + 7 − beats) cycles after the last beat of a load whose cache is present. A
decode that fails at the sweep limit then counts its unsatisfied checks one block row per cycle,
which adds at most mb + 8 cycles before its result.

Soft decoder
------------

The soft core decodes by layered offset min-sum in fixed point. Channel LLRs are 5-bit signed
values in −15 to 15, positive meaning bit 0. Posteriors P are 7-bit signed values saturating at ±63.
Check-to-variable messages have a sign and a 5-bit magnitude. The magnitude stays at or below 31,
half the posterior range, so that no single message takes a posterior at the limit across zero.
Each check keeps its minimum m1, second minimum m2 and the position of m1 within the layer, and each
edge keeps its sign.

Iteration t visits the layers in soft-list order. For each circulant (j, k) of layer i, lane c:

#. Q = sat7(P[j·Z + ((c + k) mod Z)] − R_old), where R_old is the message of this edge from
   iteration t − 1, or 0 in the first iteration. A saturated posterior (P = ±63) is taken as Q
   unchanged. Lane c belongs to check i·Z + c.
#. The min-finder takes the magnitude of Q saturated to 31, keeps the two smallest magnitudes, the
   position of the smallest (the first in list order on a tie) and the sign product. Both minima
   start at 31, so a layer of one circulant has m2 = 31.

When the layer's last circulant has been read, each edge gets R_new = sign · max(m − ms_offset, 0),
where m is m2 for the edge at the position of m1 and m1 otherwise, and its sign is the product of the
other edges' signs. The posterior is written back as P = sat7(Q + R_new). A read of a posterior
whose write-back from the previous layer is pending waits for it.

A posterior at ±63 stands for a sum that can be much larger. Taking its old message off would leave
at least 32 where the sum may be near 100, and the next layers would treat a strong bit as a weak
one and pass the small value on as small messages. Keeping Q = P avoids this. The min-finder sees no
difference, because an old message of at most 31 leaves sat7(P − R_old) with the sign of P and a
magnitude of 32 or more, which the cap turns into 31 as well. Only the write-back changes.

Let x_0 = (L < 0) be the decisions of the channel LLRs and x_t = (P < 0) the decisions when
iteration t ends. While it runs iteration t + 1, the decoder forms the syndrome H·x_t of the kept
word, layer by layer: for each circulant (j, k) of layer i and lane c it adds
x_t[j·Z + ((c + k) mod Z)] to check i·Z + c over GF(2). Each layer of the soft list is one block
row, so these parities are exactly H·x_t.

* When H·x_t = 0, the decode ends with success after iteration t + 1. It delivers x_t and reports
  t + 1, the number of iterations run.
* Otherwise iteration t + 2 follows, until the iteration budget B has run.
* After iteration B, when H·x_(B−1) ≠ 0, a count pass over the list without updates counts the
  unsatisfied checks of x_B. With a weight of zero the decode succeeds, delivers x_B and reports B.
  Otherwise it fails and reports B and that weight.

A word whose decisions satisfy every check at the end of an iteration is therefore the word
delivered, whatever the next iteration does to its posteriors. Posteriors at ±63 stand for larger
sums, so an iteration that follows a converged word can still turn one of its signs. The check of
x_t runs beside iteration t + 1 and costs no cycle. The end of every iteration and the start of the
count pass are the preemption points of the soft pool.

LLR maps
~~~~~~~~

A one-sense soft decode maps read bit b of the sense-0 slot to ``one_sense[b]``. The soft attempt
forms the pattern p = b0 + 2·b1 + 4·b2 of the three sensings (b0 from sense index 0) and maps it to
``three_sense[p]``.

Post-decode check
-----------------

After a zero-syndrome decode the core streams all ceil(N / 512) words of x, with the bits of the
last word past N set to zero. The check computes the
CRC-32 over the first user_bytes + meta_bytes bytes and compares it with the four bytes that follow.
A mismatch is a miscorrection and fails the step. Over all N bits it counts the bits where x is 1
and the sense-0 read is 0 (``corr_0to1``), and where x is 0 and the read is 1 (``corr_1to0``),
saturating at 65,535. The user data and metadata are written to ``buf_addr`` as
ceil((user_bytes + meta_bytes) / 64) beats, in bursts that never cross a 4 KB boundary and carry
at most 16 beats. Bytes of the last beat past the data have their strobes low.

Recovery ladder
---------------

Step 0 is the first read of the submitted page. Steps 1 to n, n being the length of the job's retry
list, are re-reads at offset index ``offsets[s − 1]``. Step 16 is the soft attempt. Each step from 0
to n reads the job's one slot and is decoded by a hard core. When the hard decode fails, or succeeds
with a bad CRC, the same data is decoded by a soft core with the one-sense map, without a new read.
When that also fails, or succeeds with a bad CRC, the job goes to step s + 1, or to step 16 after
step n, and keeps its slot. The soft attempt releases the job's slot, reserves three, reads the
three sensings (``sense_idx`` 0, 1 and 2, ``offset_idx`` 0) and decodes on a soft core with the
three-sense map. When that fails, or succeeds with a bad CRC, the job completes as uncorrectable
with the syndrome weight of that decode, which is 0 after a bad CRC. A job that starts at step 16
goes straight to the three-sense read.

Every bad CRC counts as a miscorrection. A soft decode that is handed back before it ends, after a
yield, a cancelled load or a drain, is not a failure. The job waits for another soft decode of the
same step, which starts again from its channel LLRs.

A read error completes the job at once with status read error, from the first failed packet of the
step, and a soft attempt requests no further sensing once one of its packets has failed. A DMA error completes it with status
DMA error. A successful step with a good CRC completes it with status ok.

Slots
-----

Each single read needs one slot, and the soft attempt three. A job keeps its slot from its first
read to its completion, and re-reads reuse it. Let F be the free slots, B the slots held by
background jobs and Q the quota (``SLOT_QUOTA``).

* At most one three-slot request gathers at a time, the oldest first. It takes every slot that is
  free, one per cycle, until it holds three or its job is aborted. A background gathering request takes a slot only while
  B < Q.
* A single-slot request is granted when F ≥ 1 and either no three-slot request is gathering, or the
  gathering request is background and B ≥ Q. A background single-slot request also needs B < Q.
* Host requests are granted before background requests, and each class in order of request.

A slot is released when its job completes, or gives it up for the soft attempt, and no packet into
it is outstanding. Because every read is written only into space reserved before it was requested,
and only one request ever holds slots while it waits for more, the retry loop keeps the deadlock
freedom of a process network with bounded FIFOs whose writers block on full channels (Intégration
des systèmes matériel/logiciel, section 4.2). The per-slot sequence number increments each time the slot is armed for a packet.

Scheduling
----------

The election follows the hardware real-time scheduler of a multithreaded processor, with a
descriptor per task and a decision every cycle (Conception d'une microarchitecture SMT avec
ordonnancement hardware pour applications temps réel, section 1.5); here the tasks are codewords.
Every cycle the hard pool's election picks at most one job per free hard core. A job is eligible for
the hard pool when its read is in and it waits for a hard decode. Each class has one winner per
cycle. The host winner is the job with the earliest absolute deadline (admission time plus
``deadline``, compared as a signed 32-bit difference), then the one eligible longest, then the lowest
id. Each background winner is the job with the largest key
(``class_weight`` << ``aging_shift``) + (now − eligible_since), saturating at 2^32 − 1, then the
lowest id. A free core, in order of core number, takes the host winner when its mask allows host
work and at least one eligible host job exists, and otherwise the allowed background winner with
the largest key, then the lowest id. While an eligible host job exists that a core's mask allows, that core takes no
background job, even when the host winner of the cycle is stale. Each winner goes to at most one
core per cycle.
