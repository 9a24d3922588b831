Kyllini-LDPC units
==================

This document fixes the connections between the units of ``kyl_top``. Every handshake is
valid/ready: a transfer happens in a cycle where both are high, valid never waits for ready, and
data is stable while valid waits. Types are those of ``kyl_pkg``. Every unit has ``clk`` and
``rst_n`` and takes ``CFG`` of type ``kyl_cfg_t`` where it needs a size.

Dataflow
--------

.. code-block:: text

   submission -> job_table -> sched (hard dispatch) -> job_table -> hard_loader -> hard_core x6
   job_table -> recovery -> sense request port;  ingest -> sense_buf;  ingest -> recovery -> job_table
   hard_core -> out_arb -> post_check -> dma -> job_table (out done) -> cpl -> completion port, ring
   hard_core -> job_table (failed decode result)
   job_table -> sched (soft dispatch) -> job_table -> llr_gen -> soft_core x2 -> out_arb
   soft_core, llr_gen -> job_table (failed decode result, job handed back)
   regs <-> cfg_mgr <-> profile_store -> fill bus -> hard and soft cores

Common cells
------------

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Ports
   * - ``kyl_fifo``
     - ``type T``, ``DEPTH``
     - ``push_valid``, ``push_ready``, ``push_data``, ``pop_valid``, ``pop_ready``, ``pop_data``,
       ``level``; registered output, no bypass
   * - ``kyl_skid``
     - ``type T``
     - ``in_valid``, ``in_ready``, ``in_data``, ``out_valid``, ``out_ready``, ``out_data``; both
       directions registered
   * - ``kyl_rx_slice``
     - ``type T``, ``DEPTH`` (2)
     - ``in_valid``, ``in_ready``, ``in_data``, ``out_valid``, ``out_ready``, ``out_data``;
       ``in_ready`` leaves a flop, ``in_valid`` and ``in_data`` go only into flops, a beat taken
       in one cycle is at the output in the next
   * - ``kyl_rr_arb``
     - ``N``
     - ``request[N]``, ``advance``, ``grant[N]`` (one-hot, combinational), ``grant_index``,
       ``grant_valid``; the pointer moves past the granted requester when ``advance`` is high
   * - ``kyl_ram_1p``
     - ``WIDTH``, ``DEPTH``
     - ``enable``, ``write``, ``address``, ``write_data``, ``read_data``; read data in the cycle
       after an enabled read, above 4,096 bits only in that cycle
   * - ``kyl_ram_2p``
     - ``WIDTH``, ``DEPTH``
     - ``write_enable``, ``write_address``, ``write_data``, ``read_enable``, ``read_address``,
       ``read_data``; read data in the cycle after the read, above 4,096 bits only in that cycle;
       a read of the address written in the same cycle returns the old word up to 4,096 bits and
       undefined data above

A FIFO whose ``DEPTH`` times the width of ``T`` passes 4,096 bits keeps its entries in a
``kyl_ram_2p`` of ``DEPTH`` words and passes them through a two-entry output queue of flops, whose
head drives ``pop_data``. A read is issued only when the queue has room for the word, counting the
word still in flight and a pop in the same cycle. Its ports and timing are those of the flop form:
``push_ready`` is low only when ``level`` equals ``DEPTH``, an entry pushed into an empty FIFO is at
the output in the next cycle, and one entry can be popped in every cycle. A FIFO of one or two
entries stays in flops at any width.

``kyl_rx_slice`` registers a whole valid/ready channel at its receiver. The pins go into a capture
stage of plain flops, and a taken beat either leaves at once, when the queue behind the stage is
empty and ``out_ready`` is high, or is stored. Ready for the next cycle is set when the stored
count plus a beat that may still be taken in the current cycle is below ``DEPTH``, so the slice
never looks at ``in_valid`` and still takes a beat in every cycle at ``DEPTH`` 2 while
``out_ready`` stays high. ``in_ready`` is low in reset and rises at the first clock edge after it.

RAM contents are not reset. A RAM wrapper of 4,096 bits or fewer is an array of flops. A larger
one is tiled from the platform's macros in synthesis. In simulation it stays an array unless
``KYL_RAM_TILED`` is defined, as in the cell testbench, which builds the tiles from the behavioural
models of the macros. The macro tables and the choice of tile are kept in ``kyl_ram_pkg`` for both
wrappers: a wrapper takes the macro whose tiles have the least total footprint, counting the 2 µm
placement halo, and the first listed on a tie.

The macros are used as their Liberty and LEF views in the ASAP7 platform describe them
(``lib/NLDM/fakeram7_256x32.lib``, ``lib/NLDM/fakeregfile_64x64.lib``, ``lef/fakeram7_256x32.lef``,
``lef/fakeregfile_64x64.lef`` and the files of the other sizes). The platform's Verilog models
disagree with these views and are not used: the register-file models carry the pins of a one-port
RAM, and every model merges a written word into the old one with an OR.

.. list-table::
   :header-rows: 1

   * - Macros
     - Pins
     - Behaviour
   * - one-port RAM, ``fakeram7_*`` and ``fakeram_*``
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``
     - ``ce_in`` and ``we_in`` high write ``wd_in``; ``ce_in`` high and ``we_in`` low read;
       ``rd_out`` is defined only in the cycle after a read
   * - register file, ``fakeregfile_*``
     - ``rclk``, ``wclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wen_in``, ``waddr_in``,
       ``wdata_in``, ``wmask_in``
     - ``wen_in`` high writes the bits whose ``wmask_in`` bit is high; ``ren_in`` high reads;
       ``rdata_out`` is defined only in the cycle after a read, and a read of the address written
       at the same edge returns undefined data

Every enable is active high. Neither view marks a pin as active low, by name or by function, and
the Liberty files characterise the write-data pins under the conditions ``we_in`` (``wen_in``) and
its inverse, the first being the write. The wrappers tie every mask bit high.

The register file has a clock pin and timing arcs of its own for each port, and its Liberty memory
group sets no order between a read and a write of one address, so such a read is undefined. The
one-port macro reads and writes through one address. Neither Liberty file gives the data output a
value for a cycle that is not a read, and the platform's Verilog models drive unknowns after an
idle cycle, so the output of both families is taken as defined only in the cycle after a read. The
behavioural models return unknowns in every undefined case.

Users of the wrappers follow from this. A user of a wrapper above 4,096 bits takes ``read_data`` in
the cycle after the read, and never uses the data of a ``kyl_ram_2p`` read of the address written
in the same cycle. In simulation the wrappers of those sizes return unknowns in both cases, in
flops as in tiles, and ``kyl_ram_2p`` warns of such a read. The read itself is not an error,
because a user may discard its data.

Job table
---------

``kyl_job_table`` holds the 128 entries. Election fields are in flops, the payload (submission
fields, binding, slots and the results so far) in a ``kyl_ram_2p``. A free-running 32-bit counter
``now`` is kept here and exported to every unit that needs time.

.. list-table::
   :header-rows: 1

   * - Port group
     - Direction
     - Signals
   * - submission
     - in
     - ``sub_valid``, ``sub_ready``, ``sub_data`` (``kyl_sub_t``)
   * - binding
     - in, out
     - ``cur_bank``, ``cur_gen``, ``prof_valid`` from ``kyl_cfg_mgr``; ``ref_inc`` and ``ref_dec``
       pulses with ``kyl_binding_t`` and profile to ``kyl_cfg_mgr``; retry list lengths and the
       offset lookup of re-reads from the profile store
   * - elections
     - out
     - ``hard_eligible[128]``, ``job_class[128]``, ``job_deadline[128]``, ``job_since[128]``,
       ``now``
   * - dispatch
     - in
     - ``hard_dispatch_valid``, ``hard_dispatch_job``, ``hard_dispatch_core`` from ``kyl_sched``;
       always accepted
   * - launch
     - out
     - ``launch_valid``, ``launch_ready``, ``launch_data`` (``kyl_hard_launch_t``) to
       ``kyl_hard_loader``
   * - reads
     - out, in
     - ``read_req`` (``kyl_read_req_t``) to ``kyl_recovery``; ``read_done`` (``kyl_read_done_t``)
       and ``slot_release`` back
   * - results
     - in
     - ``hard_result`` (``kyl_dec_result_t``) valid/ready from each hard core, for failed decodes;
       ``out_done`` (``kyl_out_done_t``) valid/ready from ``kyl_dma``
   * - completion
     - out
     - ``cpl_valid``, ``cpl_ready``, ``cpl_data`` (``kyl_cpl_t``) to ``kyl_cpl``
   * - control
     - in, out
     - ``abort_valid``, ``abort_job``, ``abort_refused``; counters' event pulses; ``dup_valid``,
       ``dup_job``

A successful hard decode sends no result to the job table. The core streams its decisions and the
step ends with ``out_done``. A failed decode (sweep limit) sends ``hard_result`` and no data.

Scheduler
---------

``kyl_sched`` runs the elections of both pools. Inputs are the election vectors of the job table,
the current scheduling table from ``kyl_cfg_mgr`` (class weights, aging shift, class masks, soft
share and credit window), ``core_enabled`` and ``core_draining`` of every core, per hard core
``core_free`` (a buffer can take a load) and ``core_load_start`` (the loader began a load into it),
and the soft-pool inputs of the section Soft pool below. It keeps a per-core pending bit from
the pick to load start, so that a hard core is not dispatched twice for one buffer, and a record of
every soft dispatch until the generator or the core shows it. Output is one dispatch per cycle per
pool at most, from a register, each of a job that was eligible in the cycle before, the control of
the soft cores and the generator, and ``dispatch_pending[8]``.

Recovery, ingest and sense buffer
---------------------------------

``kyl_recovery`` takes ``read_req``, reserves slots, arms the slots in ``kyl_ingest``
(``kyl_slot_arm_t``), issues the sense requests on the top-level port and returns ``read_done`` when
every packet of the read has ended, or at its first failed packet (``kyl_slot_done_t`` from ingest).
``slot_release`` from the job table names a job's slots; a slot is freed once its packets have
ended. ``job_abort_mark`` from the job table stops the gathering of a soft attempt whose job is
aborted and drops the reads of aborted jobs that have requested no packet. Inputs from registers
are the epoch and the background quota.

``kyl_ingest`` is the AXI4-Stream slave. It checks each beat's tag against the slot's open request,
writes accepted beats to ``kyl_sense_buf`` through requester port 0 and reports the end of each
armed packet. It counts dropped beats.

``kyl_sense_buf`` has four requester ports, each ``req_valid``, ``req_ready``, ``req``
(``kyl_sb_req_t``), ``rsp_valid``, ``rsp_data``. Port 0 is ingest, port 1 the hard loader, port 2
the LLR generator and port 3 the post-decode check. Word w of slot s is at address 76·s + w, in
bank address mod 8. A bank serves one request per cycle, port 0 first, then the others in rotation.

Every request enters a register and every ``req_ready`` leaves one. Port 0 is never refused. Its
``req_ready`` is high from the first cycle after reset, and a write reaches its bank in the cycle
after it is taken. Each read port takes its requests into a receive slice of two entries
(``kyl_rx_slice``), so it takes one request per cycle while its banks are free. Read data returns
on ``rsp_valid`` in request order per port, three cycles after the request is taken when its bank
is free and one cycle later for every cycle that it waits for the bank. A requester takes the data
on ``rsp_valid`` and keeps no more reads in flight than it has room for.

Hard pool
---------

``kyl_hard_loader`` takes ``launch`` descriptors, reads the slot's ceil(N / 512) words from port 1 of
the sense buffer and streams them to the named core: ``load_valid[6]``, ``load_ready[6]``,
``load_data`` (512 bits, shared), ``load_last``, ``load_desc`` (``kyl_hard_load_t``, stable from the
first beat to the last). It pulses ``core_load_start[c]`` when it takes a launch for core c, and
needs the header of every profile bank (``prof_hdr[4][2]`` from the profile store) for N. Its
``launch_ready`` and every output of the load stream come from flops.

``kyl_hard_core`` has:

.. list-table::
   :header-rows: 1

   * - Port group
     - Signals
   * - load
     - ``load_valid``, ``load_ready``, ``load_data``, ``load_last``, ``load_desc``
   * - status
     - ``core_free`` (a buffer is free and no load is in progress), ``idle`` (no buffer holds work);
       ``core_free`` and ``load_ready`` are flops set from the buffer states of the next cycle
   * - fill
     - ``fill_req_valid``, ``fill_req_ready``, ``fill_req`` (``kyl_fill_req_t``); ``fill_word_valid``
       and ``fill_word`` (``kyl_fill_word_t``, broadcast, taken when ``dest`` is the core's id)
   * - invalidate
     - ``commit_valid``, ``commit_profile``, ``commit_bank``: a cache tagged with that profile and
       bank is dropped; sent only for a bank written since it was last current, so a commit back to
       an unwritten bank never drops a cache in use
   * - result
     - ``result_valid``, ``result_ready``, ``result`` (``kyl_dec_result_t``), failed decodes only
   * - output
     - ``out_valid``, ``out_ready``, ``out_data`` (512 bits), ``out_last``, ``out_hdr``
       (``kyl_dec_hdr_t``); all words of x after a successful decode
   * - identity
     - ``CORE_ID`` parameter

The schedule cache of a buffer is tagged with profile, bank and generation. When a load's tag differs
the core requests a fill, and the fill bus delivers header words 0 and 1 and then the hard list. A
core decodes only with a complete cache of the right tag. A hard core has at most one fill
outstanding, because fill words name only the core.

``kyl_profile_store`` holds the profile RAM (``kyl_ram_1p``, 8,192 words of 72 bits), the LLR-map and
retry tables in flops, and copies of every profile header in flops (``prof_hdr``). It serves table
writes from ``kyl_cfg_mgr`` and the fill requests of ten lines, one for each hard core and one for
each soft context (Kyllini-LDPC configuration path, section Fill bus), host soft fills first, then
in rotation. It also
answers a retry lookup (``retry_bank``, ``retry_list``, ``retry_index``) with ``retry_offset`` from a
flop in the next cycle, and drives the length of every retry list of both banks
(``retry_lengths``) from the flops that hold them.

``kyl_cfg_mgr`` holds the current bank, validity, generation and reference count of every table
bank, the scheduling table, and the online and draining state of every core. It checks table writes
and commits from ``kyl_regs`` and answers them with accept or refuse. It broadcasts
``commit_valid`` with the profile and bank, and raises ``drain_done``.

Soft pool
---------

The soft pool is the LLR generator ``kyl_llr_gen`` and two soft cores ``kyl_soft_core``
(instances ``g_soft[0].u_core`` and ``g_soft[1].u_core`` of ``kyl_top``, ``CORE_ID`` 6 and 7).
Soft core index i (type ``soft_idx_t``) is core 6 + i in every core-numbered register and mask.
The scheduler decides every placement, switch, yield and cancel, the job table owns the job states
and the ladder, and the generator owns the loads. The rules are those of the soft-pool document.

.. code-block:: text

   job_table --soft_eligible--> sched --soft_dispatch--> job_table --soft_launch--> llr_gen
   llr_gen --load, cancel--> soft_core x2;  llr_gen --llr_return--> job_table
   sched --switch, yield--> soft_core x2;  sched --cancel_req--> llr_gen
   soft_core --result, return--> job_table;  soft_core --output--> out_arb

Job table and scheduler
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Function
   * - ``soft_eligible[128]``
     - job table, scheduler
     - the job waits for a soft decode and is on no core
   * - ``job_abort_mark[128]``
     - job table, scheduler and recovery
     - the job has an abort pending; a soft context holding it is yielded or cancelled, its
       gathering soft attempt takes no further slot, and its read that has requested no packet is
       dropped
   * - ``soft_dispatch_valid``, ``soft_dispatch_job``, ``soft_dispatch_core`` (``soft_idx_t``),
       ``soft_dispatch_ctx`` (``ctx_idx_t``)
     - scheduler, job table
     - placement of a job in a free context; always taken, queued in the table (four entries)

The job table answers a soft dispatch with a ``kyl_soft_launch_t`` on ``soft_launch_valid``,
``soft_launch_ready``, ``soft_launch`` to the generator. It names the job's slot (one-sense) or its
three slots in sense order (soft attempt), the bound profile bank and generation, the bound LLR
bank and the job's map, the step, the iteration budget and the buffer address.

The job table takes five more event sources: ``soft_result`` of each soft core (failed decodes),
``soft_return`` of each soft core and ``llr_return`` of the generator (jobs handed back, valid/ready
with ``kyl_soft_return_t``). A returned job is soft-eligible again and restarts from its channel
LLRs. Results, returns and ``out_done`` carry ``suspended``, the cycles the job spent suspended in
its context, which the table moves from execution to wait.

LLR generator
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port group
     - Signals
   * - launch
     - ``launch_valid``, ``launch_ready``, ``launch`` (``kyl_soft_launch_t``) from the job table
   * - return
     - ``return_valid``, ``return_ready``, ``return_data`` (``kyl_soft_return_t``, ``suspended``
       zero) to the job table, for a cancelled load or a dropped launch
   * - cancel request
     - ``cancel_req_valid``, ``cancel_req_core``, ``cancel_req_ctx`` from the scheduler: drop the
       launch for that context if it is queued or loading; ignored otherwise
   * - status
     - ``pending[2][2]`` to the scheduler, from flops: a launch for that core and context is queued
       or loading
   * - tables
     - ``prof_hdr[4][2]`` and ``llr_map[2][8]`` from the profile store
   * - sense buffer
     - port 2 of ``kyl_sense_buf``
   * - load, per soft core
     - ``load_valid``, ``load_ready``, ``load_ctx``, ``load_column``, ``load_llr``, ``load_last``,
       ``load_desc`` (``kyl_soft_load_t``); ``cancel_valid``, ``cancel_ctx``

The generator takes every launch in the cycle it is offered and holds it in the entry of its core
and context. Its ``launch_ready`` is a flop that is high from the first cycle after reset.
``pending[c][k]`` rises in the cycle after the launch is taken and falls in the cycle after the core
took the load's last beat, or in the cycle after the return handshake of a cancelled load or dropped
launch, so a context is never seen free by the scheduler between its dispatch and the end of its
load. A cancelled load ends with a ``cancel_valid`` pulse to its core, if the core took a beat, and
the job is offered on ``return`` from the next cycle on. A beat or sense-buffer read already offered
when the cancel comes stays offered until taken, so a cancel that meets the load's last beat leaves
the load complete and the context goes back by a yield instead. Repeated cancel requests for one
context are harmless. The load times and the pipeline are those of Kyllini-LDPC LLR generator.

Soft cores
~~~~~~~~~~

``kyl_soft_core`` has:

.. list-table::
   :header-rows: 1

   * - Port group
     - Signals
   * - load
     - ``load_valid``, ``load_ready``, ``load_ctx``, ``load_column`` (block column, 0 to nb − 1 in
       order), ``load_llr`` (256 channel LLRs of 5 bits, lanes at and above Z ignored),
       ``load_last``, ``load_desc`` (``kyl_soft_load_t``, stable for the whole load); one block
       column per cycle; ``load_ctx`` never changes in a cycle with ``load_valid`` high, and
       ``load_ready`` is a flop that answers for the ``load_ctx`` of the cycle before
   * - cancel
     - ``cancel_valid``, ``cancel_ctx``: a loading or loaded context that is not running is
       invalidated at once
   * - fill
     - ``fill_req_valid[2]``, ``fill_req_ready[2]``, ``fill_req[2]`` (``kyl_fill_req_t``), one
       request line per context, with ``soft_list`` set and ``host`` from the context's load;
       ``fill_word_valid`` and ``fill_word`` as the hard core; the fill bus delivers header words 0
       and 1 and the soft list, four entries a word
   * - invalidate
     - ``commit_valid``, ``commit_profile``, ``commit_bank``, as the hard core
   * - control
     - ``switch_valid``, ``switch_ctx``: run that context from the next preemption point of the
       running one, or at once when none runs; ``yield_valid``, ``yield_ctx``: stop that context at
       its next preemption point and hand its job back
   * - status
     - ``ctx_state[2]`` (free, loading, loaded, running, suspended, unloading), ``ctx_job[2]``,
       ``ctx_host[2]``, ``iteration_done`` pulse with ``iteration_host``, ``idle``
   * - result
     - ``result_valid``, ``result_ready``, ``result`` (``kyl_dec_result_t``) for failed decodes;
       ``return_valid``, ``return_ready``, ``return_data`` (``kyl_soft_return_t``) for jobs handed
       back by a yield
   * - output
     - as the hard core: all ceil(N / 512) words of x after a successful decode, with ``out_hdr``

A context switch at a preemption point costs no cycle, and a suspended context resumes bit-exactly.
The iteration count of a context restarts at zero only when it is loaded. A core keeps per context
the cycles it has spent suspended since its load and reports them in ``suspended``. The core has no
drain input: a draining core is kept out of elections by the scheduler, every launch already
dispatched to it loads, and the scheduler yields or cancels the contexts that must leave. Control
requests are taken every cycle they are valid, and a repeated yield or switch for the same context
is harmless.

Scheduler, configuration manager and tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``kyl_sched`` takes the soft cores' status, ``iteration_done``, the generator's ``pending``,
``soft_share``, ``credit_window``, the soft cores' masks, ``core_enabled`` and ``core_draining`` of
cores 6 and 7, and drives the soft dispatch, the control inputs of both cores and the cancel
requests. It exports ``dispatch_pending[8]``, a dispatch not yet seen at its core or the generator,
and ``kyl_cfg_mgr`` takes ``core_idle[8]``, ``dispatch_pending[8]`` and ``load_pending[8]`` (the
hard loader's and the generator's) into flops to decide when a draining core goes offline. Every core has a
bit in ``CORE_STATUS`` and ``IRQ_STATUS.DRAIN``.

The soft cores take the fill bus as cores 6 and 7 and the commit broadcast as the hard cores do,
and stream their output through the output arbiter as sources 6 and 7.

Output path
-----------

``kyl_out_arb`` grants the output stream to one core at a time, in rotation, and holds the grant
until ``out_last``. ``kyl_post_check`` takes the stream, reads the slot's sense-0 words through port
3 of the sense buffer in step, computes the CRC and the correction counts, and passes the user and
metadata beats to ``kyl_dma``. The check result (``kyl_check_t``) follows on a channel of its own,
about eight cycles after the last word, so the data beats never wait for it. ``kyl_dma`` writes them at
``buf_addr`` and, once every B response of the step is in, sends ``out_done`` to the job table. It
also takes ring writes from ``kyl_cpl`` (address and 512-bit record) and returns their responses.
Data writes use AXI ID 0 and ring writes ID 1.

``kyl_cpl`` is the completion queue. It takes ``kyl_cpl_t`` from the job table, offers it on the
completion port and to the ring, and keeps the ring pointers and stop state. ``kyl_regs`` is the
APB slave with the register map of the interface document.

Read-level tracking
-------------------

``kyl_track`` holds the shift, fresh flag and dirty mark of each of the 256 groups in flops, and the accumulators of every group (``kyl_track_acc_t``, 40 bits) in a ``kyl_ram_2p`` of 256
words. Its rules are those of the interface document, section Read-level tracking. A sample in flight is
stale from the first change of its group's shift at the end of any cycle of its flight. Each
pipeline stage compares its sample's group with the changes of the cycle, so no change bit is
kept: a toggled bit would match again after two changes within one flight.

.. list-table::
   :header-rows: 1

   * - Port group
     - Direction
     - Signals
   * - samples
     - in
     - ``sample_valid``, ``sample`` (``kyl_track_sample_t``) from the job table, high in cycle e
       when a record that is a sample enters the completion queue; registered on entry
   * - shifts
     - out
     - ``group_shift[256]`` (``level_t``), the shift flops, to the job table for binding and to the
       registers for ``TRACK_SHIFT``
   * - configuration
     - in
     - ``cfg`` (``kyl_track_cfg_t``) from the register flops of ``kyl_regs``
   * - firmware write
     - in
     - ``shift_wr_valid``, ``shift_wr_group``, ``shift_wr_shift`` from ``kyl_regs``, a pulse from a
       flop in the cycle in which the ``TRACK_SHIFT`` write completes
   * - window read
     - in, out
     - ``acc_rd_valid`` and ``acc_rd_group`` from ``kyl_regs``, held until ``acc_rd_done``;
       ``acc_rd_done`` pulse with ``acc_rd_data`` (``kyl_track_acc_t``, 0 for a fresh group), both
       from flops, two cycles after the first cycle without a check in which ``acc_rd_valid`` is
       high; the data holds the group's values after every add up to the end of that cycle
   * - events
     - out
     - ``evt_sample``, ``evt_stale``, ``evt_change`` pulses, from flops, to the counters and
       ``IRQ_STATUS.TRACK``
   * - level update
     - out, in
     - ``lvl_valid``, ``lvl_ready``, ``lvl_data`` (``lvl_t``), the top-level port, from flops

The job table raises ``sample_valid`` only for a record with status ok, ``track_en`` set and final
step 0, and checks no register. The engine checks ``cfg.enable`` in cycle e + 1. The job table
binds a job's shift from ``group_shift`` in the cycle of its submission, keeps the bound shift, the
group, ``track_en`` and ``read_shift`` with the job, and passes the bound shift in ``kyl_read_req_t``
to ``kyl_recovery``, which copies it into every sense request.

Cross-page parity
-----------------

``kyl_parity`` holds the four parity accumulators of the interface document, section Cross-page
parity. It is specified and built as a unit, and not yet instantiated in ``kyl_top``: the signals
below, and the rows of ``kyl_parity`` in the boundary table, describe the integration that is to
come.

Each accumulator is a ``kyl_ram_2p`` of 152 words of 512 bits, words 0 to 75 holding one copy and
words 76 to 151 the other. The current copy, the fresh flag, the word count and the three counts of
each accumulator are flops, and so is the record of every job (2 bits, nothing, added or failed).
The unit sits beside the decoded-data stream between the output arbiter and the post-decode check,
and in series on the check channel between the post-decode check and the write master.

.. code-block:: text

   out_arb --stream (tap)--> parity --settle--> out_arb
   post_check --check--> parity --check--> dma
   job_table --free, open--> parity --accumulator state--> job_table, regs
   llr_gen --accumulator read--> parity --word--> llr_gen;  parity --events--> regs

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Function
   * - ``stream_valid``, ``stream_ready``, ``stream_last``
     - in
     - 1 each
     - the decoded-data stream between the output arbiter and the post-decode check; a beat
       passes in a cycle in which both valid and ready are high
   * - ``stream_data``, ``stream_hdr``
     - in
     - ``beat_t``, ``hdr_t``
     - beat and its header (``job``, ``step``, ``failed``, ``par_role``, ``par_acc``)
   * - ``check_in_valid``, ``check_in_ready``, ``check_in_data``
     - in, out, in
     - ``check_t`` (``crc_ok``)
     - verdict of each stream from the post-decode check, in stream order
   * - ``check_out_valid``, ``check_out_ready``, ``check_out_data``
     - out, in, out
     - ``check_t``
     - the same check to the write master, after the commit or drop
   * - ``settle_valid``, ``settle_acc``
     - out
     - 1, 2
     - pulse when a member stream of that accumulator is committed or dropped
   * - ``free_valid``, ``free_job``, ``free_acc``
     - in
     - 1, 7, 2
     - a member's record entered the completion queue in the cycle before
   * - ``open_valid``, ``open_acc``
     - in
     - 1, 2
     - an accepted ``PAR_OPEN`` of the cycle before
   * - ``rd_valid``, ``rd_acc``, ``rd_word``
     - in
     - 1, 2, 7
     - read of one word of an accumulator's image for a combining load
   * - ``rd_data_valid``, ``rd_data``
     - out
     - 1, ``beat_t``
     - the word, zero while the accumulator is fresh, two cycles after ``rd_valid``
   * - ``acc_fresh``, ``acc_words``
     - out
     - [4], [4] × 7
     - fresh flag and word count of each accumulator
   * - ``acc_added``, ``acc_failed``, ``acc_lost``
     - out
     - [4] × 8 each
     - counts of each accumulator
   * - ``evt_commit``, ``evt_drop``
     - out
     - 1 each
     - counter events, one per member stream

The header and check types are type parameters (``hdr_t``, ``check_t``) with the defaults of the
package ``kyl_par_pkg``. A replacement must have at least the fields of the default, with the same
names and widths. Every output leaves a flop, ``stream_data`` and ``stream_hdr`` go only into flops,
and the check input passes through a ``kyl_rx_slice`` of two entries.

Stream and verdict
~~~~~~~~~~~~~~~~~~

Cycle t below is the cycle in which a beat passes on the stream, and cycle c the handshake of its
check on ``check_in``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t + 1
     - the beat is in the input flops; for a member stream, read of word k of the current copy
   * - t + 2
     - the word, or zero while fresh, XOR the beat is written to word k of the other copy; the last
       beat's stream entry is in the stream queue (16 entries)
   * - c + 1
     - the check is at the head of the input register and meets the head of the stream queue; the
       commit or drop takes effect at the end of the cycle, and the record of a committed member is
       written
   * - c + 2
     - the check is offered on ``check_out``; ``settle_valid`` and the counter event are high for
       one cycle

Every stream, member or not, has an entry in the stream queue, so checks and streams pair in
order. The verdict of c + 1 waits while ``check_out`` holds a check that the write master has not
taken, and while the last word of the same accumulator is still to be written. A member stream of
an accumulator whose verdict is pending must not reach the unit: the output arbiter marks the
accumulator at the grant of a member stream's first beat and clears the mark on ``settle_valid``,
and grants no other member stream of a marked accumulator. The first beat of the next member
stream of the accumulator may pass in cycle c + 1 or later, because the read of t + 1 then sees
the image that the verdict left. An assertion checks this.

A commit writes only the words of its stream into the copy that becomes the image, so a read
of a word at or above the word count returns undefined data. Every later stream that is committed
has the same words, so the image below the word count is always whole.

``free_valid`` raises one count of ``free_acc`` by the record of ``free_job`` and clears the record
at the end of its cycle. The job table drives it in the cycle after a member's record enters the
completion queue. ``open_valid`` sets the fresh flag and clears the word count and counts at the end
of its cycle. A read on ``rd_valid`` takes the accumulator's RAM read port in its cycle. The job
table admits no combine while a member of its accumulator is live, so no member stream ever
competes for that port, and an assertion checks it.

Implementation
~~~~~~~~~~~~~~

``make synth UNIT=kyl_parity FILELIST=rtl/kyl_parity.f`` on the RTL of commit ``597780b`` maps each
accumulator onto 16 register files of 128 × 64 bits and meets the 2.5 ns clock at the slow corner
with 800 ps to spare by the synthesis tool's layout estimate, with 13,740 cells and an area of
19,579 µm². The timing report of the same run, which buffers no net, has no negative endpoint. Its
worst path runs from ``free_job`` through the record lookup to a failed count, with 543.8 ps of
slack.

Each accumulator takes its write address from a register of its own (``write_address_copy``), and
synthesis keeps the four apart because of their name. Bits 0 and 1 of the address are equal in all
four accumulators. On commit ``75dead1``, where the register had a plain name, synthesis joined
those bits into one register that drove all 64 tiles, and the timing report missed by 119 ps on
128 endpoints.

``make equiv UNIT=kyl_parity EQUIV_FILELIST=rtl/kyl_parity.f`` proves the netlist of commit
``597780b`` equal to its RTL, and ``make equiv-routed`` with the same two settings proves the routed
netlist of its layout. The file list must be named, because the equivalence targets read the file
list of ``kyl_top``, which does not yet hold the unit. The layout of the unit alone meets every
target (Kyllini-LDPC layout, section Results).

Neighbours
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Change for the feature
   * - ``kyl_out_arb``
     - the accumulator marks above, set at a member stream's grant and cleared by ``settle_valid``
   * - ``kyl_post_check``
     - residue R0(D) for a ``par_even`` stream; no write for a failed member stream; no
       sense-buffer read and counts of 0 for a lost-read combine; check channel to ``kyl_parity``
   * - ``kyl_dma``
     - check channel from ``kyl_parity`` through an input register; ``failed`` and syndrome weight
       from the header into ``out_done``
   * - ``kyl_job_table``
     - parity fields, open flags, live counts and the admission rules; ``free`` and ``open`` to
       ``kyl_parity``; the failed stream's ``out_done`` taken as the failed soft decode of step 16
   * - ``kyl_llr_gen``
     - combining loads with the accumulator word beside the slot words
   * - ``kyl_soft_core``
     - the failed decode of step 16 of a member is streamed with ``failed`` set, in place of its
       result
   * - ``kyl_profile_store``
     - keeps the weights of the LLR map words and exports them to the job table
   * - ``kyl_regs``
     - ``PAR_OPEN`` and ``PAR_CLOSE`` passed to the job table like ``ABORT``, the status and
       counts registers, ``CNT_PAR_COMMITS`` and ``CNT_PAR_DROPS``

Unit boundaries
---------------

Every signal between two units should leave a register of the driving unit or enter a register of
the receiving unit with no logic in front of it, so that each unit closes on its own with a fifth
of the period outside every port. The table names, for each net of ``kyl_top`` between two units,
the side whose port is a register: the driver when every bit of the output comes from a flop or a
RAM read register, the receiver when every bit of the input goes only to flop data pins. A signal
marked neither passes logic in both units, and the boundary check of the layouts fails on it.

Between the job table and the scheduler, the eligibility vectors, the election fields and ``now``
leave flops of the job table, and the dispatches leave flops of the scheduler. The dispatch reaches
the job table one cycle after the pick, and the scheduler covers that cycle as Job table and
hard-pool scheduler, section Scheduler, describes.

Every output of the configuration manager leaves a flop, and the reference pulses and the drain
inputs enter it through flops. The register slave takes the abort answer and the completion pulse
into flops, the completion queue takes the ring responses into flops, and the profile store takes
the fill requests into flops and answers them from a flop. The cycles that these registers add are
given in Kyllini-LDPC configuration path and Kyllini-LDPC output path.

The job table takes each failed decode, return, ``out_done`` and ``read_done`` through an input
register of its own (``kyl_rx_slice`` of two entries), so the valid, data and ready of these
channels are registered at the table. It sends the offset lookup of a re-read from flops, and the
profile store answers it from a flop in the next cycle. An admission needs the length of its retry
list in the cycle after it samples the banks, because the start-step check decides ``ref_inc``,
which must be raised in that cycle (Kyllini-LDPC configuration path, section Reference counts). The
store therefore drives the lengths of every list of both banks from their flops, and stage 1 of the
table selects one of them. Recovery drives ``read_req_ready`` from a flop that is high in every
cycle out of reset, because no intake queue can fill. Ingest takes the arm into an input register
before its slot states and drives ``slot_done_valid`` from a flop.

The rows from ``stream_valid`` into ``kyl_parity`` to the end of the table are the signals of
cross-page parity, which is specified and not yet in ``kyl_top``. They state the side that each
signal will be registered on once the unit is integrated.

The output arbiter drives the ready of each core from a flop of its own, set a cycle ahead, and
registers the header of every core in every cycle. A beat takes the registered header of its core,
so a core must hold the header of a stream from the cycle before its first beat, as Kyllini-LDPC
output path, section Arbitration, describes.

The write master drives ``wr_ready`` and ``ring_wr_ready`` from flops, set one cycle ahead from the
room that its bus queues, its write credit and its step queue will have. It takes the checks into a
receive slice of two entries, so ``check_ready`` leaves a flop and ``check_valid`` and
``check_data`` enter flops as well. The cycles that these registers add are given in Kyllini-LDPC
output path, section Write master.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Registered in
   * - ``aging_shift``
     - ``kyl_cfg_mgr``
     - ``kyl_sched``
     - driver
   * - ``class_mask``
     - ``kyl_cfg_mgr``
     - ``kyl_sched``
     - driver
   * - ``class_weight``
     - ``kyl_cfg_mgr``
     - ``kyl_sched``
     - driver
   * - ``commit_bank``
     - ``kyl_cfg_mgr``
     - ``kyl_hard_core``, ``kyl_soft_core``
     - driver
   * - ``commit_profile``
     - ``kyl_cfg_mgr``
     - ``kyl_hard_core``, ``kyl_soft_core``
     - driver
   * - ``commit_req_ack``
     - ``kyl_cfg_mgr``
     - ``kyl_regs``
     - driver
   * - ``commit_req_refused``
     - ``kyl_cfg_mgr``
     - ``kyl_regs``
     - driver
   * - ``commit_valid``
     - ``kyl_cfg_mgr``
     - ``kyl_hard_core``, ``kyl_soft_core``
     - driver
   * - ``core_draining``
     - ``kyl_cfg_mgr``
     - ``kyl_regs``, ``kyl_sched``
     - driver
   * - ``core_enabled``
     - ``kyl_cfg_mgr``
     - ``kyl_sched``
     - driver
   * - ``core_online``
     - ``kyl_cfg_mgr``
     - ``kyl_regs``
     - driver
   * - ``credit_window``
     - ``kyl_cfg_mgr``
     - ``kyl_sched``
     - driver
   * - ``cur_bank``
     - ``kyl_cfg_mgr``
     - ``kyl_job_table``, ``kyl_regs``
     - driver
   * - ``cur_gen``
     - ``kyl_cfg_mgr``
     - ``kyl_job_table``
     - driver
   * - ``drain_done``
     - ``kyl_cfg_mgr``
     - ``kyl_regs``
     - driver
   * - ``prof_valid``
     - ``kyl_cfg_mgr``
     - ``kyl_job_table``, ``kyl_regs``
     - driver
   * - ``refcount_value``
     - ``kyl_cfg_mgr``
     - ``kyl_regs``
     - driver
   * - ``soft_share``
     - ``kyl_cfg_mgr``
     - ``kyl_sched``
     - driver
   * - ``store``
     - ``kyl_cfg_mgr``
     - ``kyl_profile_store``
     - driver
   * - ``store_valid``
     - ``kyl_cfg_mgr``
     - ``kyl_profile_store``
     - driver
   * - ``tbl_req_ack``
     - ``kyl_cfg_mgr``
     - ``kyl_regs``
     - driver
   * - ``tbl_req_refused``
     - ``kyl_cfg_mgr``
     - ``kyl_regs``
     - driver
   * - ``entry_ready``
     - ``kyl_cpl``
     - ``kyl_job_table``
     - driver
   * - ``evt_completion``
     - ``kyl_cpl``
     - ``kyl_regs``
     - receiver
   * - ``ring_error``
     - ``kyl_cpl``
     - ``kyl_regs``
     - driver
   * - ``ring_error_entry``
     - ``kyl_cpl``
     - ``kyl_regs``
     - driver
   * - ``ring_stopped``
     - ``kyl_cpl``
     - ``kyl_regs``
     - driver
   * - ``ring_tail``
     - ``kyl_cpl``
     - ``kyl_regs``
     - driver
   * - ``ring_wr_addr``
     - ``kyl_cpl``
     - ``kyl_dma``
     - driver
   * - ``ring_wr_data``
     - ``kyl_cpl``
     - ``kyl_dma``
     - driver
   * - ``ring_wr_valid``
     - ``kyl_cpl``
     - ``kyl_dma``
     - driver
   * - ``check_ready``
     - ``kyl_dma``
     - ``kyl_post_check``
     - driver
   * - ``evt_dma_error``
     - ``kyl_dma``
     - ``kyl_regs``
     - receiver
   * - ``out_done``
     - ``kyl_dma``
     - ``kyl_job_table``
     - receiver
   * - ``out_done_valid``
     - ``kyl_dma``
     - ``kyl_job_table``
     - receiver
   * - ``ring_rsp_error``
     - ``kyl_dma``
     - ``kyl_cpl``
     - receiver
   * - ``ring_rsp_valid``
     - ``kyl_dma``
     - ``kyl_cpl``
     - receiver
   * - ``ring_wr_ready``
     - ``kyl_dma``
     - ``kyl_cpl``
     - driver
   * - ``wr_ready``
     - ``kyl_dma``
     - ``kyl_post_check``
     - driver
   * - ``core_free``
     - ``kyl_hard_core``
     - ``kyl_sched``
     - driver
   * - ``core_out_data``
     - ``kyl_hard_core``
     - ``kyl_out_arb``
     - driver
   * - ``core_out_hdr``
     - ``kyl_hard_core``
     - ``kyl_out_arb``
     - receiver
   * - ``core_out_last``
     - ``kyl_hard_core``
     - ``kyl_out_arb``
     - driver
   * - ``core_out_valid``
     - ``kyl_hard_core``
     - ``kyl_out_arb``
     - driver
   * - ``fill_req``
     - ``kyl_hard_core``
     - ``kyl_profile_store``
     - receiver
   * - ``fill_req_valid``
     - ``kyl_hard_core``
     - ``kyl_profile_store``
     - both
   * - ``hard_result``
     - ``kyl_hard_core``
     - ``kyl_job_table``
     - receiver
   * - ``hard_result_valid``
     - ``kyl_hard_core``
     - ``kyl_job_table``
     - both
   * - ``load_ready``
     - ``kyl_hard_core``
     - ``kyl_hard_loader``
     - driver
   * - ``core_load_start``
     - ``kyl_hard_loader``
     - ``kyl_sched``
     - driver
   * - ``launch_ready``
     - ``kyl_hard_loader``
     - ``kyl_job_table``
     - driver
   * - ``load_data``
     - ``kyl_hard_loader``
     - ``kyl_hard_core``
     - driver
   * - ``load_desc``
     - ``kyl_hard_loader``
     - ``kyl_hard_core``
     - driver
   * - ``load_last``
     - ``kyl_hard_loader``
     - ``kyl_hard_core``
     - driver
   * - ``load_valid``
     - ``kyl_hard_loader``
     - ``kyl_hard_core``
     - driver
   * - ``sb_req``
     - ``kyl_hard_loader``
     - ``kyl_sense_buf``
     - both
   * - ``sb_req_valid``
     - ``kyl_hard_loader``
     - ``kyl_sense_buf``
     - receiver
   * - ``evt_read_error``
     - ``kyl_ingest``
     - ``kyl_regs``
     - receiver
   * - ``evt_tag_drop``
     - ``kyl_ingest``
     - ``kyl_regs``
     - receiver
   * - ``sb_req``
     - ``kyl_ingest``
     - ``kyl_sense_buf``
     - both
   * - ``sb_req_valid``
     - ``kyl_ingest``
     - ``kyl_sense_buf``
     - both
   * - ``slot_done``
     - ``kyl_ingest``
     - ``kyl_recovery``
     - driver
   * - ``slot_done_valid``
     - ``kyl_ingest``
     - ``kyl_recovery``
     - driver
   * - ``abort_ack``
     - ``kyl_job_table``
     - ``kyl_regs``
     - receiver
   * - ``abort_refused``
     - ``kyl_job_table``
     - ``kyl_regs``
     - receiver
   * - ``dup_job``
     - ``kyl_job_table``
     - ``kyl_regs``
     - driver
   * - ``entry_data``
     - ``kyl_job_table``
     - ``kyl_cpl``
     - driver
   * - ``entry_valid``
     - ``kyl_job_table``
     - ``kyl_cpl``
     - driver
   * - ``evt_dup``
     - ``kyl_job_table``
     - ``kyl_regs``
     - driver
   * - ``evt_hard_decode``
     - ``kyl_job_table``
     - ``kyl_regs``
     - driver
   * - ``evt_hard_fail``
     - ``kyl_job_table``
     - ``kyl_regs``
     - driver
   * - ``evt_miscorrection``
     - ``kyl_job_table``
     - ``kyl_regs``
     - both
   * - ``evt_rejected``
     - ``kyl_job_table``
     - ``kyl_regs``
     - receiver
   * - ``evt_uncorrectable``
     - ``kyl_job_table``
     - ``kyl_regs``
     - both
   * - ``hard_eligible``
     - ``kyl_job_table``
     - ``kyl_sched``
     - driver
   * - ``hard_result_ready``
     - ``kyl_job_table``
     - ``kyl_hard_core``
     - driver
   * - ``job_abort_mark``
     - ``kyl_job_table``
     - ``kyl_recovery``, ``kyl_sched``
     - driver
   * - ``job_class``
     - ``kyl_job_table``
     - ``kyl_sched``
     - driver
   * - ``job_deadline``
     - ``kyl_job_table``
     - ``kyl_sched``
     - driver
   * - ``job_since``
     - ``kyl_job_table``
     - ``kyl_sched``
     - driver
   * - ``launch_data``
     - ``kyl_job_table``
     - ``kyl_hard_loader``
     - driver
   * - ``launch_valid``
     - ``kyl_job_table``
     - ``kyl_hard_loader``
     - driver
   * - ``llr_return_ready``
     - ``kyl_job_table``
     - ``kyl_llr_gen``
     - driver
   * - ``now``
     - ``kyl_job_table``
     - ``kyl_recovery``, ``kyl_regs``, ``kyl_sched``
     - driver
   * - ``out_done_ready``
     - ``kyl_job_table``
     - ``kyl_dma``
     - driver
   * - ``read_done_ready``
     - ``kyl_job_table``
     - ``kyl_recovery``
     - driver
   * - ``read_req``
     - ``kyl_job_table``
     - ``kyl_recovery``
     - driver
   * - ``read_req_valid``
     - ``kyl_job_table``
     - ``kyl_recovery``
     - driver
   * - ``ref_dec_binding``
     - ``kyl_job_table``
     - ``kyl_cfg_mgr``
     - both
   * - ``ref_dec_profile``
     - ``kyl_job_table``
     - ``kyl_cfg_mgr``
     - both
   * - ``ref_dec_valid``
     - ``kyl_job_table``
     - ``kyl_cfg_mgr``
     - receiver
   * - ``ref_inc_binding``
     - ``kyl_job_table``
     - ``kyl_cfg_mgr``
     - both
   * - ``ref_inc_profile``
     - ``kyl_job_table``
     - ``kyl_cfg_mgr``
     - both
   * - ``ref_inc_valid``
     - ``kyl_job_table``
     - ``kyl_cfg_mgr``
     - receiver
   * - ``retry_bank``
     - ``kyl_job_table``
     - ``kyl_profile_store``
     - driver
   * - ``retry_index``
     - ``kyl_job_table``
     - ``kyl_profile_store``
     - driver
   * - ``retry_list``
     - ``kyl_job_table``
     - ``kyl_profile_store``
     - driver
   * - ``slot_release_count``
     - ``kyl_job_table``
     - ``kyl_recovery``
     - driver
   * - ``slot_release_slots``
     - ``kyl_job_table``
     - ``kyl_recovery``
     - driver
   * - ``slot_release_valid``
     - ``kyl_job_table``
     - ``kyl_recovery``
     - driver
   * - ``soft_eligible``
     - ``kyl_job_table``
     - ``kyl_sched``
     - driver
   * - ``soft_launch``
     - ``kyl_job_table``
     - ``kyl_llr_gen``
     - driver
   * - ``soft_launch_valid``
     - ``kyl_job_table``
     - ``kyl_llr_gen``
     - driver
   * - ``soft_result_ready``
     - ``kyl_job_table``
     - ``kyl_soft_core``
     - driver
   * - ``soft_return_ready``
     - ``kyl_job_table``
     - ``kyl_soft_core``
     - driver
   * - ``track_sample``
     - ``kyl_job_table``
     - ``kyl_track``
     - driver
   * - ``track_sample_valid``
     - ``kyl_job_table``
     - ``kyl_track``
     - receiver
   * - ``llr_core_pending`` (OR of the top)
     - ``kyl_llr_gen``
     - ``kyl_cfg_mgr``
     - both
   * - ``llr_pending``
     - ``kyl_llr_gen``
     - ``kyl_sched``
     - driver
   * - ``llr_return``
     - ``kyl_llr_gen``
     - ``kyl_job_table``
     - receiver
   * - ``llr_return_valid``
     - ``kyl_llr_gen``
     - ``kyl_job_table``
     - both
   * - ``sb_req``
     - ``kyl_llr_gen``
     - ``kyl_sense_buf``
     - receiver
   * - ``sb_req_valid``
     - ``kyl_llr_gen``
     - ``kyl_sense_buf``
     - receiver
   * - ``soft_cancel_ctx``
     - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - driver
   * - ``soft_cancel_valid``
     - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - driver
   * - ``soft_launch_ready``
     - ``kyl_llr_gen``
     - ``kyl_job_table``
     - driver
   * - ``soft_load_column``
     - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - driver
   * - ``soft_load_ctx``
     - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - driver
   * - ``soft_load_desc``
     - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - driver
   * - ``soft_load_last``
     - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - driver
   * - ``soft_load_llr``
     - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - both
   * - ``soft_load_valid``
     - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - driver
   * - ``core_out_ready``
     - ``kyl_out_arb``
     - ``kyl_hard_core``, ``kyl_soft_core``
     - driver
   * - ``stream_data``
     - ``kyl_out_arb``
     - ``kyl_post_check``
     - driver
   * - ``stream_hdr``
     - ``kyl_out_arb``
     - ``kyl_post_check``
     - driver
   * - ``stream_last``
     - ``kyl_out_arb``
     - ``kyl_post_check``
     - driver
   * - ``stream_valid``
     - ``kyl_out_arb``
     - ``kyl_post_check``
     - driver
   * - ``check_data``
     - ``kyl_post_check``
     - ``kyl_dma``
     - both
   * - ``check_valid``
     - ``kyl_post_check``
     - ``kyl_dma``
     - both
   * - ``sb_req``
     - ``kyl_post_check``
     - ``kyl_sense_buf``
     - both
   * - ``sb_req_valid``
     - ``kyl_post_check``
     - ``kyl_sense_buf``
     - receiver
   * - ``stream_ready``
     - ``kyl_post_check``
     - ``kyl_out_arb``
     - driver
   * - ``wr_beats``
     - ``kyl_post_check``
     - ``kyl_dma``
     - driver
   * - ``wr_data``
     - ``kyl_post_check``
     - ``kyl_dma``
     - driver
   * - ``wr_hdr``
     - ``kyl_post_check``
     - ``kyl_dma``
     - driver
   * - ``wr_last``
     - ``kyl_post_check``
     - ``kyl_dma``
     - driver
   * - ``wr_strb``
     - ``kyl_post_check``
     - ``kyl_dma``
     - driver
   * - ``wr_valid``
     - ``kyl_post_check``
     - ``kyl_dma``
     - driver
   * - ``fill_req_ready``
     - ``kyl_profile_store``
     - ``kyl_hard_core``, ``kyl_soft_core``
     - driver
   * - ``fill_word``
     - ``kyl_profile_store``
     - ``kyl_hard_core``, ``kyl_soft_core``
     - driver
   * - ``fill_word_valid``
     - ``kyl_profile_store``
     - ``kyl_hard_core``, ``kyl_soft_core``
     - driver
   * - ``llr_map``
     - ``kyl_profile_store``
     - ``kyl_llr_gen``
     - driver
   * - ``prof_hdr``
     - ``kyl_profile_store``
     - ``kyl_cfg_mgr``, ``kyl_hard_loader``, ``kyl_job_table``, ``kyl_llr_gen``, ``kyl_post_check``
     - driver
   * - ``retry_lengths``
     - ``kyl_profile_store``
     - ``kyl_job_table``
     - driver
   * - ``retry_offset``
     - ``kyl_profile_store``
     - ``kyl_job_table``
     - driver
   * - ``arm``
     - ``kyl_recovery``
     - ``kyl_ingest``
     - receiver
   * - ``arm_valid``
     - ``kyl_recovery``
     - ``kyl_ingest``
     - both
   * - ``background_slots``
     - ``kyl_recovery``
     - ``kyl_regs``
     - driver
   * - ``evt_sense_req``
     - ``kyl_recovery``
     - ``kyl_regs``
     - receiver
   * - ``free_slots``
     - ``kyl_recovery``
     - ``kyl_regs``
     - driver
   * - ``read_done``
     - ``kyl_recovery``
     - ``kyl_job_table``
     - both
   * - ``read_done_valid``
     - ``kyl_recovery``
     - ``kyl_job_table``
     - both
   * - ``read_req_ready``
     - ``kyl_recovery``
     - ``kyl_job_table``
     - driver
   * - ``abort_job``
     - ``kyl_regs``
     - ``kyl_job_table``
     - driver
   * - ``abort_valid``
     - ``kyl_regs``
     - ``kyl_job_table``
     - driver
   * - ``commit_req_table``
     - ``kyl_regs``
     - ``kyl_cfg_mgr``
     - driver
   * - ``commit_req_valid``
     - ``kyl_regs``
     - ``kyl_cfg_mgr``
     - driver
   * - ``core_enable``
     - ``kyl_regs``
     - ``kyl_cfg_mgr``
     - driver
   * - ``epoch``
     - ``kyl_regs``
     - ``kyl_recovery``
     - driver
   * - ``refcount_bank``
     - ``kyl_regs``
     - ``kyl_cfg_mgr``
     - driver
   * - ``refcount_table``
     - ``kyl_regs``
     - ``kyl_cfg_mgr``
     - driver
   * - ``ring_base``
     - ``kyl_regs``
     - ``kyl_cpl``
     - driver
   * - ``ring_en``
     - ``kyl_regs``
     - ``kyl_cpl``
     - driver
   * - ``ring_head``
     - ``kyl_regs``
     - ``kyl_cpl``
     - driver
   * - ``ring_size``
     - ``kyl_regs``
     - ``kyl_cpl``
     - driver
   * - ``slot_quota``
     - ``kyl_regs``
     - ``kyl_recovery``
     - driver
   * - ``tbl_req``
     - ``kyl_regs``
     - ``kyl_cfg_mgr``
     - driver
   * - ``tbl_req_valid``
     - ``kyl_regs``
     - ``kyl_cfg_mgr``
     - driver
   * - ``acc_rd_group``
     - ``kyl_regs``
     - ``kyl_track``
     - driver
   * - ``acc_rd_valid``
     - ``kyl_regs``
     - ``kyl_track``
     - driver
   * - ``shift_wr_group``
     - ``kyl_regs``
     - ``kyl_track``
     - driver
   * - ``shift_wr_shift``
     - ``kyl_regs``
     - ``kyl_track``
     - driver
   * - ``shift_wr_valid``
     - ``kyl_regs``
     - ``kyl_track``
     - driver
   * - ``track_cfg``
     - ``kyl_regs``
     - ``kyl_track``
     - driver
   * - ``cancel_req_core``
     - ``kyl_sched``
     - ``kyl_llr_gen``
     - driver
   * - ``cancel_req_ctx``
     - ``kyl_sched``
     - ``kyl_llr_gen``
     - driver
   * - ``cancel_req_valid``
     - ``kyl_sched``
     - ``kyl_llr_gen``
     - driver
   * - ``dispatch_pending``
     - ``kyl_sched``
     - ``kyl_cfg_mgr``
     - both
   * - ``hard_dispatch_core``
     - ``kyl_sched``
     - ``kyl_job_table``
     - driver
   * - ``hard_dispatch_job``
     - ``kyl_sched``
     - ``kyl_job_table``
     - driver
   * - ``hard_dispatch_valid``
     - ``kyl_sched``
     - ``kyl_job_table``
     - driver
   * - ``soft_dispatch_core``
     - ``kyl_sched``
     - ``kyl_job_table``
     - driver
   * - ``soft_dispatch_ctx``
     - ``kyl_sched``
     - ``kyl_job_table``
     - driver
   * - ``soft_dispatch_job``
     - ``kyl_sched``
     - ``kyl_job_table``
     - driver
   * - ``soft_dispatch_valid``
     - ``kyl_sched``
     - ``kyl_job_table``
     - driver
   * - ``switch_ctx``
     - ``kyl_sched``
     - ``kyl_soft_core``
     - driver
   * - ``switch_valid``
     - ``kyl_sched``
     - ``kyl_soft_core``
     - driver
   * - ``yield_ctx``
     - ``kyl_sched``
     - ``kyl_soft_core``
     - driver
   * - ``yield_valid``
     - ``kyl_sched``
     - ``kyl_soft_core``
     - driver
   * - ``sb_req_ready``
     - ``kyl_sense_buf``
     - ``kyl_hard_loader``, ``kyl_ingest``, ``kyl_llr_gen``, ``kyl_post_check``
     - driver
   * - ``sb_rsp_data``
     - ``kyl_sense_buf``
     - ``kyl_hard_loader``, ``kyl_llr_gen``
     - driver
   * - ``sb_rsp_data``
     - ``kyl_sense_buf``
     - ``kyl_post_check``
     - driver
   * - ``sb_rsp_valid``
     - ``kyl_sense_buf``
     - ``kyl_hard_loader``, ``kyl_llr_gen``, ``kyl_post_check``
     - driver
   * - ``core_out_data``
     - ``kyl_soft_core``
     - ``kyl_out_arb``
     - driver
   * - ``core_out_hdr``
     - ``kyl_soft_core``
     - ``kyl_out_arb``
     - receiver
   * - ``core_out_last``
     - ``kyl_soft_core``
     - ``kyl_out_arb``
     - driver
   * - ``core_out_valid``
     - ``kyl_soft_core``
     - ``kyl_out_arb``
     - driver
   * - ``ctx_host``
     - ``kyl_soft_core``
     - ``kyl_sched``
     - driver
   * - ``ctx_job``
     - ``kyl_soft_core``
     - ``kyl_sched``
     - driver
   * - ``ctx_state``
     - ``kyl_soft_core``
     - ``kyl_sched``
     - driver
   * - ``fill_req``
     - ``kyl_soft_core``
     - ``kyl_profile_store``
     - receiver
   * - ``fill_req_valid``
     - ``kyl_soft_core``
     - ``kyl_profile_store``
     - both
   * - ``iteration_done``
     - ``kyl_soft_core``
     - ``kyl_sched``
     - driver
   * - ``iteration_host``
     - ``kyl_soft_core``
     - ``kyl_sched``
     - driver
   * - ``soft_idle``
     - ``kyl_soft_core``
     - ``kyl_cfg_mgr``
     - receiver
   * - ``soft_load_ready``
     - ``kyl_soft_core``
     - ``kyl_llr_gen``
     - driver
   * - ``soft_result``
     - ``kyl_soft_core``
     - ``kyl_job_table``
     - receiver
   * - ``soft_result_valid``
     - ``kyl_soft_core``
     - ``kyl_job_table``
     - both
   * - ``soft_return``
     - ``kyl_soft_core``
     - ``kyl_job_table``
     - receiver
   * - ``soft_return_valid``
     - ``kyl_soft_core``
     - ``kyl_job_table``
     - both
   * - ``acc_rd_data``
     - ``kyl_track``
     - ``kyl_regs``
     - driver
   * - ``acc_rd_done``
     - ``kyl_track``
     - ``kyl_regs``
     - driver
   * - ``evt_shift_change``
     - ``kyl_track``
     - ``kyl_regs``
     - driver
   * - ``evt_track_sample``
     - ``kyl_track``
     - ``kyl_regs``
     - driver
   * - ``evt_track_stale``
     - ``kyl_track``
     - ``kyl_regs``
     - driver
   * - ``group_shift``
     - ``kyl_track``
     - ``kyl_job_table``, ``kyl_regs``
     - driver
   * - ``stream_valid``
     - ``kyl_out_arb``
     - ``kyl_parity``
     - driver
   * - ``stream_data``, ``stream_hdr``, ``stream_last``
     - ``kyl_out_arb``
     - ``kyl_parity``
     - both
   * - ``stream_ready``
     - ``kyl_post_check``
     - ``kyl_parity``
     - driver
   * - ``settle_valid``, ``settle_acc``
     - ``kyl_parity``
     - ``kyl_out_arb``
     - driver
   * - ``check_in_valid``, ``check_in_data``
     - ``kyl_post_check``
     - ``kyl_parity``
     - both
   * - ``check_in_ready``
     - ``kyl_parity``
     - ``kyl_post_check``
     - driver
   * - ``check_out_valid``, ``check_out_data``
     - ``kyl_parity``
     - ``kyl_dma``
     - both
   * - ``check_out_ready``
     - ``kyl_dma``
     - ``kyl_parity``
     - driver
   * - ``free_valid``, ``free_job``, ``free_acc``
     - ``kyl_job_table``
     - ``kyl_parity``
     - driver
   * - ``open_valid``, ``open_acc``
     - ``kyl_job_table``
     - ``kyl_parity``
     - driver
   * - ``rd_valid``, ``rd_acc``, ``rd_word``
     - ``kyl_llr_gen``
     - ``kyl_parity``
     - driver
   * - ``rd_data_valid``, ``rd_data``
     - ``kyl_parity``
     - ``kyl_llr_gen``
     - driver
   * - ``acc_fresh``, ``acc_words``, ``acc_added``, ``acc_failed``, ``acc_lost``
     - ``kyl_parity``
     - ``kyl_job_table``, ``kyl_regs``
     - driver
   * - ``evt_par_commit``, ``evt_par_drop``
     - ``kyl_parity``
     - ``kyl_regs``
     - driver
   * - ``par_req_valid``, ``par_req_acc``, ``par_req_close``
     - ``kyl_regs``
     - ``kyl_job_table``
     - driver
   * - ``par_req_ack``, ``par_req_refused``
     - ``kyl_job_table``
     - ``kyl_regs``
     - receiver
   * - ``acc_open``, ``acc_members``, ``acc_combine``
     - ``kyl_job_table``
     - ``kyl_regs``
     - driver
   * - ``llr_map``
     - ``kyl_profile_store``
     - ``kyl_job_table``
     - driver


Event counters
--------------

Each counter of the register file has one source. The job table pulses ``evt_rejected``,
``evt_dup``, ``evt_miscorrection``, ``evt_uncorrectable``, and ``evt_hard_decode`` and
``evt_hard_fail`` with one bit per hard core. The completion queue pulses ``evt_completion`` as a
record enters it, ingest ``evt_tag_drop`` and ``evt_read_error``, the DMA ``evt_dma_error`` and
recovery ``evt_sense_req`` on each sense-request handshake. The tracking engine pulses
``evt_sample``, ``evt_stale`` and ``evt_change``.
