Kyllini-LDPC netlist checks
===========================

Every unit of ``kyl_top`` is synthesized alone and its netlist is proved equal to its RTL by the
equivalence checker. The netlist of a unit that has been laid out is proved the same way after
routing. The whole block's netlist runs top-level tests in the simulator from unknown values, and
the soft core's routed netlist runs one of its unit tests. The tools and their options are kept
in ``tools/``.

Equivalence
-----------

``make equiv`` takes the units from the module instances of ``kyl_top`` and proves each one in a
folder of its own under ``build/equiv``, two at a time (``EQUIV_JOBS``). ``make equiv UNIT=<unit>``
proves one. A unit is synthesized from ``rtl/kyl_top.f`` with the settings and constraints of
``make synth``, at its default parameters. These are the values that ``kyl_top`` gives every
instance, except ``CORE_ID``: the proof covers hard core 0 and soft core 6. ``CORE_ID`` only sets
the core number in headers and results and the fill-bus destination that the core accepts, so the
other instances differ from the proved one by a constant.

The reference is the RTL as read, with no optimization. The proof claims that each power-up of the
netlist behaves as some power-up of the RTL, cycle for cycle at the unit's ports. Registers need not
pair one to one. An unknown value of the reference would be left free, so the netlist would have to
agree whatever it held, but every unknown fails the unit before the proof, so each proof runs with
none. The RAM macros are black boxes in both designs and are compared at their pins, so the proof
covers the wrappers that tile them and every connection to them, but not the macros' contents or the
project's macro models. The block has one clock, so no crossing is checked.

The unknowns that fail a unit are those of the RTL (a constant ``'x``, a read that can pass the end
of an array, a z, an undriven net or a case without a default) and the x defaults that the reference
writes where the RTL has no x. A register that an ``always_ff`` block loads on more than one branch,
where the branches exclude each other (a chain of ``if`` and ``else if``, or the items of a
``case``), becomes a choice whose default is x, below a multiplexer that holds the register when no
branch is taken. A final ``else`` that holds the register does not avoid it. Such a register is
therefore loaded by separate ``if`` statements with the branch of highest priority last, by one
select under one enable, or from a next value computed in ``always_comb`` that starts from the
register's own value.

Only a proof passes. A difference, a time-out, an undecided result, an unknown value of the
reference and a run that could not start each fail the unit, and the target fails with the list of
such units. ``build/equiv/summary.txt`` has one row per unit with the outcome, the cell count, the
wall times of synthesis and proof, and the count of x defaults.

.. list-table:: ``make equiv``, wall times in minutes and seconds
   :header-rows: 1

   * - Unit
     - RTL of commit
     - Cells
     - x defaults
     - Outcome
     - Synthesis
     - Proof
     - Peak memory of the proof
   * - ``kyl_sched``
     - f92f18d
     - 217,894
     - 0
     - proved
     - 1:42
     - 3:58
     - 3.3 GB
   * - ``kyl_hard_core``
     - f92f18d
     - 142,419
     - 0
     - proved
     - 0:46
     - 2:21
     - 2.6 GB
   * - ``kyl_job_table``
     - 574c2df
     - 69,692
     - 0
     - proved
     - 0:12
     - 0:24
     - 1.5 GB
   * - ``kyl_recovery``
     - 4b6c5c7
     - 52,215
     - 0
     - proved
     - 0:09
     - 0:21
     - 1.1 GB
   * - ``kyl_post_check``
     - f92f18d
     - 38,049
     - 0
     - proved
     - 0:05
     - 0:29
     - 0.7 GB
   * - ``kyl_track``
     - f92f18d
     - 17,308
     - 0
     - proved
     - 0:09
     - 0:13
     - 0.5 GB
   * - ``kyl_profile_store``
     - 6d10daf
     - 17,204
     - 0
     - proved
     - 0:03
     - 0:05
     - 0.4 GB
   * - ``kyl_cpl``
     - f92f18d
     - 11,166
     - 0
     - proved
     - 0:02
     - 0:05
     - 0.2 GB
   * - ``kyl_out_arb``
     - f92f18d
     - 7,738
     - 0
     - proved
     - 0:01
     - 0:05
     - 0.3 GB
   * - ``kyl_dma``
     - ca26ee4
     - 8,001
     - 0
     - proved
     - 0:01
     - 0:03
     - 0.2 GB
   * - ``kyl_cfg_mgr``
     - 574c2df
     - 3,240
     - 0
     - proved
     - 0:01
     - 0:02
     - 0.2 GB
   * - ``kyl_soft_core``
     - 6d10daf
     - 207,194
     - 0
     - proved
     - 0:30
     - 1:40
     - 3.4 GB
   * - ``kyl_llr_gen``
     - d59ee11
     - 46,762
     - 0
     - proved
     - 0:05
     - 0:11
     - 0.9 GB
   * - ``kyl_sense_buf``
     - 184c12e
     - 18,756
     - 0
     - proved
     - 0:16
     - 0:31
     - 0.6 GB
   * - ``kyl_ingest``
     - 184c12e
     - 12,801
     - 0
     - proved
     - 0:07
     - 0:23
     - 0.3 GB
   * - ``kyl_hard_loader``
     - 184c12e
     - 12,482
     - 0
     - proved
     - 0:05
     - 0:12
     - 0.3 GB
   * - ``kyl_regs``
     - 2ac4993
     - 5,819
     - 0
     - proved
     - 0:01
     - 0:04
     -

``kyl_job_table``, ``kyl_cfg_mgr``, ``kyl_recovery``, ``kyl_llr_gen``, ``kyl_soft_core`` and
``kyl_profile_store`` were proved with ``make equiv UNIT=<unit>`` and ``make equiv-routed
UNIT=<unit>`` on the RTL of the commits in the tables, whose files of each unit are those of
commit 418ebb6, after the layouts of the layout document and beside other layouts and simulations
on 8 cores. The files of the other units have not changed since the commits given for them.

The units of commit f92f18d were proved with ``make equiv UNIT=<unit>``, one at a time,
beside layouts and other jobs on a machine whose load average was 12 to 17 on 8 cores, so the wall
times are longer than those of an idle machine. Each was proved with no unknown in its reference.
The five units of commit 184c12e were proved the same way earlier in the same run of layouts, and
their RTL is that of commit f92f18d (the one line that commit f92f18d adds to the package is a type
that none of them uses). The RTL of ``kyl_regs`` at commit 2ac4993 is that of commit f92f18d. The eight units that had x defaults on earlier RTL (32 in all, 14 of them in
``kyl_soft_core``) were rewritten in the register forms above. ``kyl_dma`` was proved again on
the RTL of commit ca26ee4, which changed its response tracking.

The tracking registers, added to ``kyl_regs`` after commit e636d53, loaded the slave's ``owner``
and ``apb_prdata`` in branches that exclude each other, which gave its reference two x defaults.
Both registers are now loaded by separate ``if`` statements, and the proof of commit 2ac4993 in
the table has no x default.

``make equiv-routed`` proves the routed netlists in the same way, with the stages of the unit's
own synthesis as hints. It reads each unit's routed netlist from the layout's results under
``build/pnr`` (``ROUTED_DIR``), or from ``ROUTED_NETLIST_<unit>``, and fails a unit that has none
with a message that names the missing file.

.. list-table:: ``make equiv-routed`` against the RTL of the layouts' commits, wall times in
   minutes and seconds
   :header-rows: 1

   * - Unit
     - Layout made from commit
     - Cells
     - Outcome
     - Proof
     - Peak memory
   * - ``kyl_sched``
     - f92f18d
     - 220,397
     - proved
     - 2:47
     - 3.4 GB
   * - ``kyl_hard_core``
     - f92f18d
     - 185,800
     - proved
     - 2:11
     - 2.6 GB
   * - ``kyl_job_table``
     - 574c2df
     - 127,574
     - proved
     - 0:30
     - 1.4 GB
   * - ``kyl_recovery``
     - 4b6c5c7
     - 66,428
     - proved
     - 0:22
     - 1.1 GB
   * - ``kyl_post_check``
     - 6d00ede
     - 54,504
     - proved
     - 0:38
     - 0.8 GB
   * - ``kyl_profile_store``
     - 6d10daf
     - 28,475
     - proved
     - 0:06
     - 0.4 GB
   * - ``kyl_track``
     - f92f18d
     - 21,940
     - proved
     - 0:11
     - 0.5 GB
   * - ``kyl_out_arb``
     - 1f61efc
     - 19,929
     - proved
     - 0:06
     - 0.3 GB
   * - ``kyl_cpl``
     - 184c12e
     - 16,840
     - proved
     - 0:08
     - 0.2 GB
   * - ``kyl_dma``
     - ca26ee4
     - 13,719
     - proved
     - 0:03
     - 0.2 GB
   * - ``kyl_cfg_mgr``
     - 574c2df
     - 5,510
     - proved
     - 0:02
     - 0.1 GB
   * - ``kyl_soft_core``
     - 6d10daf
     - 335,247
     - proved
     - 1:53
     - 3.5 GB
   * - ``kyl_llr_gen``
     - d59ee11
     - 66,824
     - proved
     - 0:11
     - 0.9 GB
   * - ``kyl_sense_buf``
     - 184c12e
     - 37,318
     - proved
     - 0:08
     - 0.6 GB
   * - ``kyl_hard_loader``
     - 184c12e
     - 19,442
     - proved
     - 0:10
     - 0.3 GB
   * - ``kyl_ingest``
     - 184c12e
     - 18,244
     - proved
     - 0:04
     - 0.3 GB

Each layout of the table is the one given in Kyllini-LDPC layout, section Results, where the
files that each unit's synthesis reads are compared between the commit of its layout and commit
f92f18d. The proofs ran with ``make equiv-routed UNIT=<unit>``, one at a time beside layouts and
other jobs, after the proof of the unit's synthesized netlist whose stages they take as hints. The
cell counts of the routed netlists include the buffers that layout added and the unit's macros.

``make equiv-routed UNIT=kyl_regs`` proved the routed netlist of the registers (9,668 cells), laid
out with ``make pnr-unit`` on the RTL of commit 2ac4993, in 0:03. The routed netlists of
``kyl_soft_core``, ``kyl_llr_gen``, ``kyl_sense_buf``, ``kyl_hard_loader`` and ``kyl_ingest`` were
proved on their layouts of commit 184c12e in the same way, so every unit of ``kyl_top`` has a
proof of its routed netlist on the RTL of commit f92f18d. The routed netlist of ``kyl_dma`` was
proved against its RTL of commit ca26ee4 on the layout of that commit.

Gate-level simulation
---------------------

``make gate-sim`` synthesizes ``kyl_top`` with the settings of ``make synth`` and runs it with the
platform's RVT cell models and the project's macro models of ``dv/macros``. Cell timing is off and
no register is given a start value, so the run starts from unknown values throughout and only the
reset makes them known. The netlist is rebuilt only when a source of ``rtl/kyl_top.f`` or the
constraints change. ``TOP_LOCK`` names a lock file that the synthesis and the simulation take, where
other whole-block jobs share the machine.

The tests are the top-level tests of the RTL, unchanged, and the testbench checks the same ports
and model. Each module runs in a simulation of its own.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Tests
   * - ``kyl_top``, synthesized
     - ``test_top_reset_known`` (every control output known in the 200 cycles after each of two
       resets), every test of ``test_top_basic``, and ``test_soft_decodes_per_profile`` of
       ``test_top_soft``
   * - ``kyl_soft_core``, routed
     - ``test_error_free_every_z`` of the soft-core suite

The netlist has no inner names. The top testbench finds the soft pool by the job table's
``soft_eligible`` in the RTL, so the gate-level run sets ``KYL_SOFT_POOL=1`` in its place. The
other tests of ``test_top_soft`` watch the soft contexts through inner names and are not run on the
netlist. ``test_soft_decodes_per_profile`` checks ports only. The RTL's assertions are not part of
the netlist, so the gate-level run checks only what the testbench sees at the ports.

.. list-table:: Gate-level runs on the RTL of commit e636d53
   :header-rows: 1

   * - Run
     - Outcome
     - Cycles
     - Wall time in the test
     - Peak memory
   * - synthesis of ``kyl_top`` (``make gate-netlist``)
     - 1,716,364 cells
     -
     - 13 min 8 s
     - 5.1 GB
   * - ``test_control_outputs_known`` on ``kyl_top``
     - passed
     - 410
     - 20 min 10 s
     - 15.0 GB for the two modules
   * - ``test_register_reset_values`` on ``kyl_top``
     - passed
     - 538
     - 22 min 13 s
     -
   * - ``test_all_job_ids`` on ``kyl_top``
     - passed
     - 2,017
     - 45 min 31 s
     -
   * - ``test_rejected_and_duplicate`` on ``kyl_top``
     - passed
     - 2,076
     - 46 min 13 s
     -
   * - ``test_resubmit_on_completion`` on ``kyl_top``, in a run of its own
     - passed
     - 2,761
     - 60 min 8 s
     - 15.0 GB
   * - ``test_error_free_every_z`` on the routed ``kyl_soft_core``
     - passed
     - 4,848
     - 15 min 1 s
     - 3.4 GB

The whole block simulated at 0.3 to 1.9 cycles a second on a machine loaded with other work. The
tests ran with ``GATE_TOP_TESTS`` set to the two modules and ``GATE_TOP_FILTER`` to the four tests.
The test of ``test_top_basic`` that is left (``test_smoke``, 4,095 cycles) and
``test_soft_decodes_per_profile`` (36,960 cycles) need about 1 to 4 hours and 6 to 28 hours at
that rate, and were not run on this netlist.
``GATE_TIMEOUT`` (172,800 s a module by default) bounds each module's run. The soft core's run
took the routed netlist of the layout of the RTL of commit e636d53, the one proved above.

On the RTL of commit f92f18d, ``test_top_reset_known`` and ``test_smoke`` were run one after the
other, each in a ``make gate-sim`` of its own with ``GATE_TOP_TESTS`` and ``GATE_TOP_FILTER`` set to
that test alone (``^test_top_reset_known\.`` and ``^test_top_basic\.test_smoke``) and with a
progress line every 50 cycles (``KYL_PROGRESS_CYCLES=50``).

.. list-table:: Gate-level runs on the RTL of commit f92f18d
   :header-rows: 1

   * - Run
     - Outcome
     - Cycles
     - Wall time in the test
     - Peak memory
   * - synthesis of ``kyl_top`` (``make gate-netlist``)
     - 1,778,879 cells
     -
     - 13 min 24 s
     - 5.7 GB
   * - ``test_control_outputs_known`` on ``kyl_top``
     - passed
     - 410
     - 9 min 49 s
     - 14.9 GB
   * - ``test_smoke`` on ``kyl_top``
     - passed
     - 4,111
     - 34 min 39 s
     - 14.9 GB

The netlist is identical to the one that ``make synth`` wrote for ``kyl_top`` on the same commit.
Each simulation was built in about a minute and held 14 GB before the test began. The first 50
cycles, from unknown values through the reset, took 7 to 8 minutes, and the block then ran at 2.5
to 2.8 cycles a second. Two earlier starts of ``test_top_reset_known`` were stopped before the
first progress line, because the memory left free beside other jobs fell under 3 GB. The other
tests of ``test_top_basic`` and ``test_soft_decodes_per_profile`` were not run on this netlist.
The soft-core part of ``make gate-sim`` failed in each of these runs, because no routed netlist of
``kyl_soft_core`` had been made from this RTL.

``test_control_outputs_known`` also runs in the top suite, where the RTL starts from random
two-state values. It also passes with the RTL started from unknown values (``SUITE_RANDOM_INIT=``
on the command line). The LLR generator's ``launch_ready`` is high without a launch, so it never
reads the entry state that the unknown data of an empty soft-launch FIFO would select.
