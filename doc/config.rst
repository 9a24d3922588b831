Kyllini-LDPC configuration path
===============================

Firmware reaches the block through ``kyl_regs``, the APB4 slave. Registers that only hold a value
or a status live there. Requests that another unit may refuse (table writes, commits and aborts)
are passed to the unit that owns the state, which accepts or refuses them. ``kyl_cfg_mgr`` owns
the banks, generations, reference counts, the scheduling table and the core states.
``kyl_profile_store`` holds the table contents and serves the fill bus that loads the schedule
caches of the cores. The register map, reset values and refusal rules are those of the interface
specification (Registers, Table window, Cores and drains). This document gives the cycle behaviour
behind them.

Register access
---------------

The slave decodes an access in its setup phase. An access to a register held in ``kyl_regs``
completes with ``pready`` in the first access cycle. An access that needs an owner raises the
owner's request at the end of the setup phase and completes in the cycle in which the owner's
answer reaches the slave from a flop.

.. list-table::
   :header-rows: 1

   * - Access
     - Owner
     - ``pready`` in access cycle
   * - read of any register but ``TRACK_ACC`` and ``TRACK_COUNT``, write of a local register, an
       undefined address, a write to a read-only register, or a write refused by the slave's own
       range rules
     - none
     - 1
   * - ``TRACK_ACC`` or ``TRACK_COUNT`` read
     - ``kyl_track``
     - later, because the read waits for a cycle in which no tracking sample is checked
       (Kyllini-LDPC interface, section Firmware window)
   * - ``TBL_DATA2`` write, accepted or refused
     - ``kyl_cfg_mgr``
     - 2
   * - ``COMMIT`` write, accepted or refused
     - ``kyl_cfg_mgr``
     - 2, or up to 4 while a table word is settling
   * - ``ABORT`` write, accepted or refused
     - ``kyl_job_table``
     - 2

A table word or commit request is a level ``valid`` with its data, held until the configuration
manager answers. The answer is ``ack`` together with ``refused``, both from flops. The manager
checks the request in the first cycle in which ``valid`` is high and no answer is out, and answers
in the next cycle. The request is done in the cycle in which ``valid`` and ``ack`` are both high, and
``valid`` falls at the edge that ends that cycle. The manager ignores ``valid`` in its answer cycle,
so each request is checked once. A commit that waits for a table word to settle is checked up to
two cycles later, so every access ends within four cycles.

An abort request is a one-cycle pulse of ``abort_valid`` with ``abort_job`` in the first access
cycle. The job table answers it in that cycle, and the slave takes ``abort_ack`` and
``abort_refused`` into flops and completes the access in the next cycle. The job table therefore
takes an abort in the cycle before ``pready``.

A refused request completes with ``pslverr`` and changes nothing in the registers. An accepted
``TBL_DATA2`` write stores ``TBL_DATA2`` and advances the index of ``TBL_ADDR`` at the edge that
ends the answer cycle.

.. list-table::
   :header-rows: 1

   * - Request
     - Signals
   * - table word
     - ``tbl_req_valid``, ``tbl_req`` (``kyl_tbl_write_t``), ``tbl_req_ack``, ``tbl_req_refused``
   * - commit
     - ``commit_req_valid``, ``commit_req_table`` (3 bits), ``commit_req_ack``,
       ``commit_req_refused``
   * - abort
     - ``abort_valid``, ``abort_job``, ``abort_ack``, ``abort_refused``

Register fields are written from the bits that the register table names, and other bits of the
write are ignored. Range rules (``SLOT_QUOTA``, ``RING_SIZE``, ``CORE_ENABLE``) are applied to
those field bits only. A read of ``COMMIT`` or ``ABORT`` returns zero without an error. A write to
a counter is a write to a read-only register and is refused.

Events and counters
~~~~~~~~~~~~~~~~~~~

Other units report events as one-cycle pulses. ``evt_hard_decode`` and ``evt_hard_fail`` have one
bit per hard core, and every set bit counts. Each pulse is registered once before it reaches its
counter, so a counter shows an event two cycles after the pulse. A read that clears a counter
returns the value before any event still on its way, and such an event is counted after the clear,
so no event is lost.

.. list-table::
   :header-rows: 1

   * - Input
     - Source
     - Register
   * - ``evt_completion``
     - completion queue, as a record enters it
     - ``CNT_COMPLETIONS``, ``IRQ_STATUS.CPL``
   * - ``evt_rejected``, ``evt_dup`` with ``dup_job``
     - job table
     - ``CNT_REJECTED``, ``CNT_DUP_ID``, ``ERR_STATUS.DUP_ID``, ``ERR_JOB``
   * - ``evt_tag_drop``, ``evt_read_error``
     - ingest
     - ``CNT_TAG_DROPS``, ``CNT_READ_ERRORS``
   * - ``evt_miscorrection``
     - post-decode check
     - ``CNT_MISCORRECTIONS``
   * - ``evt_dma_error``
     - DMA
     - ``CNT_DMA_ERRORS``
   * - ``evt_uncorrectable``
     - job table
     - ``CNT_UNCORRECTABLE``
   * - ``evt_hard_decode``, ``evt_hard_fail``
     - hard cores
     - ``CNT_HARD_DECODES``, ``CNT_HARD_FAILS``
   * - ``evt_sense_req``
     - recovery
     - ``CNT_SENSE_REQS``
   * - ``ring_error`` with ``ring_error_entry``
     - completion queue
     - ``ERR_STATUS.RING``, ``RING_STATUS.ENTRY``
   * - ``ring_tail``, ``ring_stopped``
     - completion queue
     - ``RING_TAIL``, ``RING_STATUS.STOPPED``
   * - ``free_slots``, ``background_slots``
     - recovery
     - ``SLOT_STATUS``
   * - ``now``
     - job table
     - ``TIME``

Interrupt status
~~~~~~~~~~~~~~~~

Status bits are set at the edge that ends the cycle of their event, and ``irq`` follows the status
bits in the same cycle. ``IRQ_STATUS.CPL`` counts the completion pulses since it was last cleared.
It takes each pulse from the staging flop of the counters, one cycle after ``evt_completion``, so
the pulse enters the slave only through a flop. It is set at the edge that ends the cycle after the
``evt_completion`` pulse that brings the count to ``IRQ_COAL_COUNT``. With ``IRQ_COAL_TIMER`` at T
above zero, a first ``evt_completion`` pulse in cycle c also sets it at the edge that ends cycle
c + T, so it reads as set from cycle c + T + 1. A write of one to ``CPL`` restarts the count and the
timer. A new ``IRQ_COAL_COUNT`` is compared with the count only when a completion is counted, so a
value at or below the completions already counted sets ``CPL`` with the next one. A new
``IRQ_COAL_TIMER`` is compared in every cycle, so a value of at most w − c, where its write
completes in cycle w, sets ``CPL`` at the edge that ends cycle w. ``ERROR`` is set in the cycle
of a duplicate submission or a ring error, and ``DRAIN`` in the cycle of any ``drain_done``. A write
of one to ``IRQ_STATUS`` or ``ERR_STATUS`` clears in the first access cycle of the write. Where that
is the cycle in which the bit is set again, the bit stays set, and a completion pulsed in the cycle
before is the first of the new count.

Banks and generations
---------------------

Every table has a current bank, bit t of ``cur_bank`` for table t. Each profile bank also has a
validity bit and an 8-bit generation. The job table samples ``cur_bank``, ``cur_gen`` (the
generation of the current bank of each profile) and ``prof_valid`` (the validity of that bank) when
it admits a job, and binds the job to them. All three leave flops. ``cur_gen`` and ``prof_valid``
are copies of the current bank's generation and validity, loaded at the edge at which a commit moves
``cur_bank``, so the three always agree.

.. list-table::
   :header-rows: 1

   * - State
     - Reset
     - Changed by
   * - current bank of each table
     - 0
     - an accepted commit of the table, which selects the other bank
   * - profile bank valid
     - 0
     - set by an accepted commit of the bank, cleared by an accepted write into it
   * - profile bank generation
     - 0
     - incremented by every accepted commit of the bank, wrapping at 256

A commit takes effect at the edge that ends the cycle in which it is checked. Its answer reaches
the slave in the next cycle, in which ``COMMIT`` completes. An admission that samples the banks in
the check cycle therefore binds to the old bank, and every later admission to the new one. The LLR,
retry and scheduling tables carry no generation, because no cache holds them.

Reference counts
~~~~~~~~~~~~~~~~

Each profile bank, each LLR bank and each retry bank has an 8-bit count. ``ref_inc`` carries the
profile and the ``kyl_binding_t`` of an admitted job and raises the count of its profile bank, its
LLR bank and its retry bank. ``ref_dec`` carries the same binding when the job's record enters the
completion queue. A rejected job is never counted. An increment and a decrement of one bank in the
same cycle leave its count unchanged.

Both pulses enter the configuration manager through an entry register, and the count flops change
at the edge that ends the cycle after the pulse. The table word check uses the count with the
entry register's update applied, so it sees a pulse from the cycle after it, as an unregistered
count would. ``REFCOUNT`` reads a register of that count, so a read shows a pulse of cycle e when
its setup cycle is e + 2 or later. The job table must raise ``ref_inc`` in the cycle in which it
samples ``cur_bank`` or in the next cycle. A table write into a bank that has just stopped being
current is checked at least three cycles after the commit's check, so a reference on its way is
always counted before that check.

Table writes
~~~~~~~~~~~~

The configuration manager checks a table word in the first cycle of its request, against the
current bank and the count of that cycle, which includes the reference pulses of every earlier
cycle. A count that falls to zero by a pulse in that cycle therefore does not change the answer.
The refusal rules are those of the interface specification. An accepted word takes effect at the
edge that ends the check, one cycle before its answer. An accepted profile, LLR or retry word is
passed to the profile store one cycle after the check. A scheduling word stays in the configuration
manager.

.. list-table::
   :header-rows: 1

   * - Table
     - Held in
     - Stored as
   * - profiles
     - profile RAM, 8,192 words of 72 bits at {profile, bank, index}
     - every word, and header words 0 and 1 also in the header copies ``prof_hdr``
   * - LLR maps
     - flops of the profile store
     - ``kyl_llr_map_t`` with its reserved bits cleared
   * - retry lists
     - flops of the profile store
     - a length and fifteen offsets per list and bank
   * - scheduling
     - flops of the configuration manager
     - the fields of both words, per bank

The length of every retry list of both banks leaves these flops directly (``retry_lengths``), and
the job table selects an admission's length in the cycle after the admission samples the banks,
within the reference rule above. A retry lookup (``retry_bank``, ``retry_list``, ``retry_index``) is
answered with ``retry_offset`` from a flop in the next cycle. An index of 15 returns offset zero.

Commit
~~~~~~

A commit of profile p validates the header copy of the bank that is not current, with the rules of
the interface specification. The check of each header copy is registered, and the header copy is
written two cycles after the table word is accepted. A commit is therefore held, without an
answer, during the two cycles after an accepted table word. A commit of table 7 is refused. The
LLR, retry and scheduling tables are committed without a check.

An accepted commit of a profile bank that was written since it was last current is broadcast to
the schedule caches on ``commit_valid``, ``commit_profile`` and ``commit_bank`` in the cycle after
the commit, and every cache tagged with that profile and bank is dropped. The new generation also
differs from the tag of any cache filled before the bank was rewritten, so a stale cache misses on
either rule. A commit back to a bank that was not written (it may still have references) is
accepted and increments its generation but is not broadcast, because a decode running from a cache
of that bank must keep it. Later jobs bound to the new generation miss on the tag and refill with
the same content.

Scheduling table
~~~~~~~~~~~~~~~~

Both banks of the scheduling table are kept in flops. The fields of the current bank go to the
scheduler from output flops, which are loaded from the committed bank at the edge at which the
commit takes effect, so a commit swaps all of them at one edge. A table word never writes the
current bank, so the output flops need no other update.

.. list-table::
   :header-rows: 1

   * - Output
     - Width
     - Reset
   * - ``class_weight``
     - 4 × 8
     - 0
   * - ``aging_shift``
     - 4
     - 4
   * - ``soft_share``
     - 8
     - 64
   * - ``credit_window``
     - 8
     - 16
   * - ``class_mask``
     - 8 × 4
     - all ones

Core drains
-----------

``core_enabled`` to the scheduler is ``CORE_ENABLE`` registered once in the configuration manager,
so elections for a core stop in the second cycle in which its bit reads as zero. The configuration
manager judges every core, hard or soft, by the same three inputs. A core has finished its work in
a cycle in which all of these hold:

.. list-table::
   :header-rows: 1

   * - Input
     - Hard core (0 to 5)
     - Soft core (6 and 7)
   * - ``core_idle``
     - the core's ``idle``: both codeword buffers empty
     - the core's ``idle``: both contexts free
   * - ``dispatch_pending`` low
     - no dispatch from the scheduler waits for its load start
     - no dispatch from the scheduler waits to be taken by the LLR generator
   * - ``load_pending`` low
     - the hard loader holds no launch for the core, from the acceptance of the launch to the last
       beat taken by the core
     - the generator's ``pending`` is low for both contexts of the core

Each source must raise its signal no later than the edge at which the previous one drops, so that
the three inputs leave no gap. A hard core holds ``idle`` low from the edge after the first beat of
a load until the decode and any output of it are done. A soft core holds ``idle`` low from the edge
after the first beat of a load into a context until that context is free again, which includes the
output of a successful decode and the hand-back of a yielded job. The scheduler keeps
``dispatch_pending`` of a soft core high from the edge after the dispatch until the edge after the
generator has taken the launch, and never dispatches to a core in a cycle in which its
``core_enabled`` bit is low.

The three inputs enter the configuration manager through flops, so the manager sees in each cycle
whether the core had finished in the cycle before. In every cycle in which a core's enable bit is
low and the core is online, the manager either takes it offline or marks it draining. It takes the
core offline when the core had finished in the cycle before and ``core_enabled`` was low in that
cycle and is low in this one, so no election in either cycle could have picked the core. The bit
reads as zero from the cycle w in which the ``CORE_ENABLE`` write completes, so an idle core goes
offline at the edge that ends cycle w + 2.
Going offline clears the online and draining bits of ``CORE_STATUS`` and pulses ``drain_done`` at
the same edge. A core whose bit is set again is online from the next cycle, its draining bit clears
and no ``drain_done`` is made. Which contexts of a draining soft core finish and which are handed
back is decided by the scheduler, as the soft-pool document describes under Drains. The
configuration manager only waits for the core to be empty.

Jobs hold their bank references from admission to completion, whatever core decodes them, so the
reference counts need nothing for the soft pool. The commit broadcast (``commit_valid``) reaches
every core, soft cores included. It is made only for a bank that was rewritten, and such a bank had
no reference when it was written, so no resident soft context can be using it.

Fill bus
--------

The fill bus has ten request lines. Lines 0 to 5 are the hard cores, lines 6 and 7 contexts 0 and 1
of soft core 6, and lines 8 and 9 contexts 0 and 1 of soft core 7. Each line requests a fill with
``fill_req_valid`` and ``kyl_fill_req_t``, held until ``fill_req_ready`` of that line pulses or, on
a soft core's line, until the request is dropped as described below. A hard
core requests on its one line. A soft context requests on its own line as soon as its cache waits
for a fill, whatever the other line of its core does, so a soft core can have a request on both
lines at once and a host context's request never waits behind a request of the core's background
context. The profile store takes the requests into flops and grants from them, and
``fill_req_ready`` leaves a flop in the cycle after the grant, so a request rising in cycle r is
granted no sooner than cycle r + 1 and answered no sooner than cycle r + 2. The store serves one
fill at a time. When it is idle, it grants a line whose request has both ``soft_list`` and
``host`` set, if there is one, and otherwise any line, in both cases in rotation from the line
after the last one granted. A granted request shows in the flops for two more cycles, in which its
own fill holds the store, so it is never granted twice.

A soft core lowers a line before its answer when the context that requested is freed with its fill
still waiting (a cancelled load or a job handed back), so that the next load of that context is
not held behind a fill that no job needs. Because the store grants from its flops, an answer on
that line in either of the first two cycles in which it is low is the answer to the dropped
request. That fill streams, and the core takes none of its words. The line stays low in those two
cycles and the context takes no load until they have passed.

A fill streams header words 0 and 1 and then the list that it names, from the header copy of the
requested profile bank.

.. list-table::
   :header-rows: 1

   * - List
     - Indices
     - Words
   * - hard
     - from 512
     - ``hard_words``, at most 512
   * - soft
     - from 64
     - ceil(``soft_count`` / 4), at most 256

The store reads one word per cycle from the profile RAM and broadcasts it two cycles after the read
as ``kyl_fill_word_t``, with ``dest`` the core of the granted line, the word's index and ``last`` on
the final word. The word is registered once for each core and ``fill_word`` has one copy per core,
all equal, because a single register would drive the loads of eight cores across the block.
Because the store serves one fill at a time, every word for a core belongs to the fill that was
answered last on one of its lines. The first word of a fill comes two or more cycles after its
answer, and the answer of a core's next fill can come in the cycle of the last word of its
previous fill.
The next fill is granted in the cycle after the last read of the previous one. A table word for the
profile RAM takes the RAM in the cycle in which it arrives, and the fill read of that cycle moves
to the next one, so ``fill_word_valid`` can drop between words of a fill. Because table words
arrive at most once in three cycles, a fill always proceeds at two thirds of a word per cycle or
faster, and a table word never waits. A fill never names a bank that can be written, because the
requesting core holds a job bound to that bank.

Cross-page parity
-----------------

The configuration path's part of cross-page parity is specified here and not yet built into
``kyl_top``. The registers and their refusal rules are those of the interface document, section
Cross-page parity.

.. list-table::
   :header-rows: 1

   * - Item
     - Rule with the feature
   * - LLR map words
     - The profile store keeps bits 65:50 of each word, the four parity weights, and clears only
       bits 71:66. The weights follow the bank rules of the LLR table: they are written into the
       shadow bank, take effect at its commit, and a bank with references is never written.
   * - ``llr_map`` to the job table
     - The profile store drives the maps of both banks to the job table from the same flops as to
       the LLR generator, for the weight that an admission binds.
   * - ``PAR_OPEN``, ``PAR_CLOSE`` writes
     - Owner ``kyl_job_table``, a pulse of ``par_req_valid`` in the first access cycle answered in
       that cycle, ``pready`` in access cycle 2, as for ``ABORT``.
   * - ``PAR_STATUS0`` to ``PAR_STATUS3``, ``PAR_COUNTS0`` to ``PAR_COUNTS3`` reads
     - No owner, ``pready`` in access cycle 1, from ``acc_open``, ``acc_members`` and
       ``acc_combine`` of the job table and ``acc_fresh``, ``acc_words``, ``acc_added``,
       ``acc_failed`` and ``acc_lost`` of ``kyl_parity``.
   * - ``evt_par_commit``, ``evt_par_drop``
     - From ``kyl_parity``, counted in ``CNT_PAR_COMMITS`` and ``CNT_PAR_DROPS`` under the rules
       of Events and counters.

When requests meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - admission in the cycle in which a commit is checked
     - the job binds to the bank that was current before the commit
   * - admission in the cycle in which ``COMMIT`` completes, or later
     - the job binds to the new bank
   * - ``ref_inc`` or ``ref_dec`` in the cycle before a table word check
     - the check sees the count with the pulse applied
   * - ``ref_inc`` and ``ref_dec`` of one bank in one cycle
     - the count is unchanged
   * - a count falls to zero in the cycle of a table word check
     - the check sees the count before the change
   * - table word and commit
     - cannot meet, because both come from the APB
   * - commit right after a table word
     - the commit waits until the header copy and its check include the word
   * - commit back to a bank with references
     - accepted, generation incremented, caches of that bank dropped
   * - table word during a fill
     - the word takes the RAM and the fill resumes in the next cycle
   * - host soft fill and other fill requests
     - the host soft fill is granted first
   * - enable bit set while the core drains
     - online from the next cycle, no ``drain_done``
   * - enable bit cleared while the core has finished
     - offline at the end of the third cycle with the bit low, with ``drain_done``
   * - status bit cleared and set in one cycle
     - the bit stays set
   * - counter read and event in one cycle
     - the read returns the count without the event, which is counted after the clear
