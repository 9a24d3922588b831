Kyllini-LDPC hard core
======================

The hard core ``kyl_hard_core`` decodes one codeword at a time by weighted bit flipping, one
hard-list word per cycle, exactly as Kyllini-LDPC algorithms defines it in its section Hard
decoder. It has two codeword buffers, each with its own schedule cache. While one buffer decodes,
the other streams out its finished codeword, takes the next load and has its syndrome built, so the
next decode starts at step 0. The ports are those of Kyllini-LDPC units, section Hard pool.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``kyl_hard_core``
     - buffer states, load, fill requests, decode order, output stream and result
   * - ``kyl_hard_cache``
     - one schedule cache: tag, header words, hard list
   * - ``kyl_hard_cwbuf``
     - one codeword buffer: read bits and decisions
   * - ``kyl_hard_engine``
     - decode sequence and the flip pipeline
   * - ``kyl_hard_syndrome``
     - syndrome of the decode (row reads, landing of one word of flips per cycle, zero flag) and of
       the spare buffer (build from the read bits, longest column)
   * - ``kyl_hard_rotate``
     - 256-lane barrel rotator

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Instances per core
   * - Read bits
     - ``kyl_ram_2p``, 76 words of 512 bits
     - 2
   * - Decisions
     - eight ``kyl_ram_2p`` banks of 76 words of 64 bits
     - 2 × 8
   * - Hard list
     - ``kyl_ram_2p``, 512 words of 72 bits
     - 2
   * - Profile header
     - flops, two words of 72 bits
     - 2
   * - Syndrome
     - flops, 20 rows of 256 bits
     - 2

Codeword bit 512·w + i is bit i of word w, as in the sense buffer. A load writes the read bits and
the decisions of a word together, so the decisions start equal to the read bits. The decisions are
split into banks of 64 lanes, the smallest Z, so the write-back of a column enables only the banks
that hold it. No neighbouring column that shares the 512-bit word is read and written back, so no
read-modify-write hazard exists, and a column of several hard-list words never collides with a
write-back.

Buffers
-------

Each buffer is free, loading, loaded, decoding, done, or streaming its output. A load starts in the
lowest free buffer with its first beat, and the core accepts every beat of it at full rate.
``core_free`` is high while a buffer is free and no load is under way, and ``idle`` while both
buffers are free. ``core_free`` and ``load_ready`` are flops, set from the buffer states that the
next cycle will hold, so they change in the same cycle as the states. A buffer is built once its cache is complete, while its load goes on or after it.
When both buffers can be built, the one whose load ended first goes first. A buffer is decoded once
it is built and its load has ended. A finished buffer streams its decisions or
offers its result while the other buffer decodes, and becomes free with its last output beat or
when the result is taken. When both buffers have finished, the one that finished first goes first.

Schedule caches
---------------

The first beat of a load compares the profile, bank and generation of ``load_desc`` with the tag of
the buffer's cache. On a match the cache is used as it is. Otherwise the cache takes the new tag
and requests a fill, with ``soft_list`` and ``host`` low. One fill is open at a time. Its words are
taken when ``dest`` equals ``CORE_ID``: index 0 and 1 are the header words and index 512 onwards
the hard list. The word marked ``last`` completes the cache, and a buffer is decoded only with a
complete cache. A commit of the cache's profile and bank clears the tag's valid bit, so the next
load with that tag fills again. A decode or fill already under way goes on, because the bank it
reads cannot be rewritten while its job holds a reference.

Syndrome build
--------------

The core has one build unit and two syndrome sets. The build unit walks the hard list of a buffer
that is loading or loaded, once its cache is complete, and adds H·y into the spare set, one
hard-list word per cycle. The spare set is cleared when a build starts and is held once the build
has ended. A decode starts by copying the spare set into the decode set in one cycle, which frees
the build unit for the other buffer. The build also counts K, the words of the list's longest
column, which sets the decode's landing delay E = D + K − 1 and is copied with the spare set. A build starts only after the previous one has been copied, so
one spare set serves both buffers.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - B0
     - hard-list read
   * - B1
     - word address and lane group of the column
   * - B2
     - read-bit read, or a wait while the column's word is not loaded yet
   * - B3
     - lanes of the column taken from the read bits, copied to period Z
   * - B4
     - one rotator per circulant of the word turns the lanes into row order, and each is added into
       its row

While the buffer is loading, a word waits in B2 until the load has written the word that holds its
column. The word read behind it is dropped and read again, so the build loses one cycle more than
the wait. A list that names a column past the load waits for the end of the load and adds zeros, so
the build never hangs. The rows of a column are distinct in a valid list, so the circulants that
land on one row in the same cycle are combined by OR.

A load delivers 2, 4 or 8 columns per cycle, and the build takes one hard-list word per cycle, so
the build falls behind the load after its first few words and ends after it. Waits therefore occur
only when the load pauses or the list is out of order.

Decode pipeline
---------------

A decode runs the sweeps from the built syndrome. One word enters the pipeline every cycle, and
nothing stalls inside a decode.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - hard-list read
   * - S1
     - hard-list word registered
   * - S2
     - four 20-way row selects of the syndrome, copied to period Z; zero flag; codeword read of the
       column's word
   * - S3
     - four rotations into column lane order; lanes of the column taken from the read bits and
       decisions
   * - S4
     - unsatisfied count saturating at 15, energy, threshold and flips; stop rule
   * - S5
     - decision write-back
   * - S6 to S10
     - the word's pairs and the flips, copied to period Z, delayed; in S(E) the word takes the
       flips of the first word at or after it that ends a column, which is its own column's last
       word on a valid list
   * - S(E + 1)
     - four rotators turn the flips into the row order of the word's pairs, and the rows of the
       pairs are inverted; the rows of a word are distinct in a valid list, so the pairs are
       combined by OR

A row of Z = 64 or 128 lanes is copied across all 256 lanes before a rotation, so a rotation of the
whole vector by the shift is one modulo Z. Lanes at and above Z never hold a check bit, because the
landing masks them.

Flip delay
----------

Every word lands its own pairs, so the four rotators of S(E + 1) serve any column, and a column of
k words lands over k successive cycles. The rows of the word of step t are written into the syndrome
flops at the end of its S(E + 1) cycle. Step t + E reads the flops in its S2 cycle, which is the
next cycle, so it sees them, and step t + E − 1 reads them one cycle too early, so it does not. The
pipeline never stalls inside a decode, so steps and cycles stay in step.

A word can land only once its column has decided. The last word of a column of k words is k − 1
steps behind its first, so a single delay for every word must cover the longest column of the list,
E = D + K − 1. On a list whose columns all fit in one word, such as the production profile, the word
waits in S6 only, and E = D = 6 as with a landing of the whole column at once. A landing per
column instead would need up to 20 rows in one cycle, because a column of five words may be followed
by columns of one word whose landings fall in the same cycles.

A decision needs the column's decisions as they stand. A column's decision is written in S5, and
the codeword read of S2 sees only writes of four or more steps before. When the same column comes
back within three steps, which happens only on lists of three words or fewer, S4 takes the
decisions from S5, S6 or S7 instead.

Stop rule and result
--------------------

Step h stops the decode in S4 when the zero flag it read in S2 is set and none of steps h − E + 1
to h − 1 flipped a bit. A decision with no flipped lane is not a pending flip. Steps after h are
discarded, and the flips of the steps before h are all empty, so nothing in flight changes the
decisions. Words still waiting to land are dropped too, because their columns either flipped
nothing or end at step h or later and never decide. The sweep count is 0 for a stop at step 0 and s + 1 for a stop at a step of sweep s.

After the last step of the last sweep the pipeline drains, so every pending flip lands, and the
zero flag decides success. A failed decode counts the unsatisfied checks one syndrome row per cycle
through a two-stage 256-bit population count, and reports the sweep limit and that weight on the
result port. A successful decode streams all ceil(N / 512) words of its decisions with
``decoder`` hard and its sweep count in ``out_hdr``. Lanes past N in the last word are sent as
zeros.

Cycle counts
------------

Let W be the hard-list words and L the sweep limit. A build starts in the first cycle in which the
build unit is free and a buffer that is loading or loaded has a complete cache. With a cache hit
that is the cycle after the first beat. Cycle 0 of the build is the cycle in which it starts.

.. list-table::
   :header-rows: 1

   * - Build event
     - Cycle
   * - word t issued, without waits
     - 1 + t
   * - last word added
     - W + 4
   * - built
     - W + 5

A decode starts in the first cycle in which its buffer is built, its load has ended and the engine
is free. Cycle 0 of the decode is the cycle in which it starts. The next decode can start in the
cycle in which this one reports done.

.. list-table::
   :header-rows: 1

   * - Decode event
     - Cycle
   * - step t issued
     - 1 + t
   * - done after a stop before step h
     - 6 + h
   * - done at the sweep limit, success
     - 3 + E + L·W
   * - done at the sweep limit, failure
     - 26 + E + L·W

A codeword read without error is done 6 cycles after its decode starts. When the build has ended
before the previous decode reports done, a decode costs the steps it runs plus 6 cycles, W fewer
than the cost W + steps + D used in Kyllini-LDPC model results, section Hard decoder cost. On the
production profile at a sweep limit of 12 that puts the mean at about 422 cycles, well under the
612 cycles that six cores need.

On an idle core the decode waits for the build. On the production profile (W = 152, 76 beats) a
cache hit starts the build one cycle after the first beat, so the decode starts 83 cycles after the
last beat. The engine also idles when the other buffer's decode is shorter than the output stream,
the next load and the tail of its build together, about 240 cycles on the production profile when
the output and the load run at full rate.

Synthesis
---------

``make synth UNIT=kyl_hard_core FILELIST=rtl/kyl_hard_core.f`` synthesizes the core alone at the
slow corner with a 2,500 ps clock.

.. list-table::
   :header-rows: 1

   * - Landing
     - Cells
     - Registers
     - Register-file macros
     - Area
     - Worst slack
   * - four rotators, one word per cycle
     - 141,818
     - 21,126
     - 48
     - 33,146 um²
     - 407 ps
   * - twenty rotators, one column per cycle
     - 164,576
     - 20,683
     - 48
     - 35,630 um²
     - 95 ps

Both rows were synthesized with the same tool and settings, the second from the design before the
landing was narrowed. Four rotators save 22,758 cells and 2,484 um², fewer than the 32,768
two-input selections of the sixteen rotators removed, because every syndrome row now selects its
flips from one of four rotators, and the words waiting to land hold up to five copies of the flips.
The build adds about 40,000 cells and 5,800 um², most of it in the spare rows, their landing
selects and the copy into the decode rows. The worst path runs from the decode's Z selection through
the landing mask into the syndrome rows.
