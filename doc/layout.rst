Kyllini-LDPC layout
===================

Kyllini-LDPC holds about 1.7 million cells and 1,042 memory macros, far past the 40,000 cells
that a flat layout run can take on the project's machines. It is therefore laid out unit by unit,
one layout for each of the 16 modules that ``kyl_top`` instantiates. The six hard cores and the
two soft cores are laid out once each. ``syn/pnr/boundaries.py`` then checks every signal
between two units against one clock period from the port figures of both layouts (see
Boundaries).

.. list-table:: Units of ``kyl_top`` on the RTL of commit e636d53
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Memory macros
     - Port bits
   * - ``kyl_soft_core``
     - 207,126
     - 346
     - 2,268
   * - ``kyl_sched``
     - 183,160
     - none
     - 9,070
   * - ``kyl_hard_core``
     - 142,295
     - 48
     - 1,415
   * - ``kyl_job_table``
     - 59,278
     - 5
     - 11,570
   * - ``kyl_llr_gen``
     - 46,129
     - none
     - 4,911
   * - ``kyl_recovery``
     - 44,974
     - 1
     - 458
   * - ``kyl_post_check``
     - 32,351
     - none
     - 3,586
   * - ``kyl_sense_buf``
     - 17,371
     - 48
     - 4,166
   * - ``kyl_profile_store``
     - 17,095
     - 8
     - 3,158
   * - ``kyl_ingest``
     - 12,979
     - none
     - 1,105
   * - ``kyl_hard_loader``
     - 12,681
     - none
     - 2,923
   * - ``kyl_cpl``
     - 11,173
     - none
     - 1,029
   * - ``kyl_dma``
     - 7,415
     - none
     - 2,091
   * - ``kyl_out_arb``
     - 6,586
     - none
     - 5,780
   * - ``kyl_regs``
     - 3,486
     - none
     - 474
   * - ``kyl_cfg_mgr``
     - 2,930
     - none
     - 1,571

The top itself holds no logic besides its instances and an OR gate for each soft core, so it has
no layout of its own. Its assembly from hardened units is not done (see Known limits).

Flow
----

``make pnr UNIT=<unit>`` synthesizes the unit from ``rtl/<unit>.f``, or from ``rtl/kyl_top.f``
where the unit has no file list of its own, with the project's own synthesis (the same run as ``make synth``) and takes that netlist through the stock
OpenROAD-flow-scripts stages on the router: floorplan, macro placement, power grid, placement,
clock tree, global and detailed route, fill, extraction and the GDS merge. ``make pnr`` without
``UNIT`` lays out every unit in turn and fails if any one fails. Each run starts from an empty
``build/pnr/<unit>``. The synthesis step fails the run when its own timing estimate is negative.
A unit is synthesized at its default parameters, which are those that ``kyl_top`` gives it, except
``CORE_ID`` of the hard and soft cores (see Known limits).

The estimates of wire resistance and capacitance that the repairs of placement, clock tree and
global route use are made from the platform's extraction rules, the same rules as the final
extraction. With the platform's layer values alone, the final extraction took about 20 ps from
the hold slack that repair had left in ``kyl_soft_core``.

A unit is laid out from ``syn/pnr/<unit>/config.mk`` and ``syn/pnr/<unit>/constraint.sdc``. The
settings that every unit shares are in ``syn/pnr/common.mk``, which each ``config.mk`` includes.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/pnr/common.mk``
     - platform, corners, macro halo, macro views, hooks
   * - ``syn/pnr/<unit>/config.mk``
     - top module, SDC, macros of the unit, core utilisation and placement density
   * - ``syn/pnr/<unit>/constraint.sdc``
     - clock and port delays
   * - ``syn/pnr/reset_delay.tcl``
     - port delays of ``rst_n``, added from placement on
   * - ``syn/pnr/figures_report.tcl``
     - timing at each corner, the worst setup slack at WC of each port, whether each port reaches
       the unit's registers through logic, area, cell usage and antenna check after the final
       extraction, into ``6_figures.rpt``
   * - ``syn/pnr/check_reports.py``
     - reads the figures, the router's DRC report and the run's wall time and peak memory, writes
       ``build/pnr/<unit>/summary.txt`` and checks the targets
   * - ``syn/pnr/boundaries.py``
     - reads the port figures of every unit and the instances of ``kyl_top``, writes
       ``build/pnr/boundaries.txt`` and checks every signal between two units against the period and
       for a register on one side
   * - ``syn/pnr/parse_check.tcl``
     - reads a unit's settings and SDC against a stand-in netlist

Corners
-------

Setup is closed at the slow corner and hold at the fast one. Both checks are reported at both
corners after the final extraction, and a layout must meet both at both. ``CORNER = WC`` selects
the slow corner wherever the flow reads a single corner.

.. list-table::
   :header-rows: 1

   * - Corner
     - Standard cells
     - Voltage
     - Temperature
   * - WC
     - RVT, SS
     - 0.63 V
     - 100 °C
   * - BC
     - RVT, FF
     - 0.77 V
     - 25 °C

The memory macros have one Liberty view, which is read at both corners.

Memory macros
-------------

The RAM wrapper maps every array over 4,096 bits onto the platform's ``fakeram`` and
``fakeregfile`` macros, and each ``config.mk`` lists those of its unit in ``UNIT_MACROS``, from
which ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` are formed. The macros have no GDS of their own,
so the merge accepts them empty (``GDS_ALLOW_EMPTY = fake.*``). The flow's macro placer places
them with a halo of 2 µm on each side (``MACRO_PLACE_HALO = 2 2``), the same halo that the
platform's power grid keeps around a macro. Every macro keeps its whole halo, so neighbours stand
at least 4 µm apart. The register files have a pin on every third track of one long edge, and two
such edges can face each other across a channel.

The layout reads the macros' LEF from copies that ``syn/pnr/macro_lef.py`` writes into
``build/pnr/macro_lef``. In the platform's ``fakeregfile_128x64`` and in most ``fakeram`` LEFs the
M4 supply rails begin 24 nm from the signal pins on the pin edge, where M4 wider than 25 nm needs
72 nm of spacing. Every wire that reached such a pin was a spacing fault against the rail, about
2,700 of them in ``kyl_hard_core``, whether neighbouring macros shared their halos or not. The
copies begin those rails 72 nm past the pins, as ``fakeregfile_64x64`` already does, and change
nothing else. The macros have no layout of their own, so the rails exist only in these views.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
   * - ``kyl_llr_gen``
     - none
   * - ``kyl_hard_core``
     - 48 ``fakeregfile_128x64``
   * - ``kyl_soft_core``
     - 274 ``fakeregfile_128x64``, 72 ``fakeregfile_64x64``
   * - ``kyl_job_table``
     - 5 ``fakeregfile_128x64``
   * - ``kyl_recovery``
     - 1 ``fakeregfile_128x64``
   * - ``kyl_sense_buf``
     - 48 ``fakeram7_256x256``
   * - ``kyl_profile_store``
     - 8 ``fakeram7_2048x39``

The other units have no macros.

Constraints
-----------

The clock ``clk`` has a period of 2,500 ps and 50 ps of uncertainty for setup and hold. The
layout constraints keep no margin for wires beyond that, unlike those of synthesis, because the
wires are now extracted.

Every port is taken to be registered in a neighbouring unit, with a fifth of the period left to
the logic and wires outside at worst and 20 ps at best.

.. list-table::
   :header-rows: 1

   * - Ports
     - Minimum delay
     - Maximum delay
     - Reason
   * - data inputs
     - 20 ps
     - 500 ps
     - launched by a neighbouring register, a fifth of the period outside at worst
   * - outputs
     - 20 ps
     - 500 ps
     - captured by a neighbouring register, a fifth of the period outside at worst
   * - ``rst_n``
     - 20 ps, from placement on
     - 500 ps, from placement on
     - as the data inputs, once its net is buffered
   * - ``clk``
     - none
     - none
     - clock source

The neighbouring registers are clocked by the same tree as the unit's own, so the delays count
from the clock as it reaches a register of the unit (``-reference_pin``), not from the clock
port. Counted from the port, every input path needs about the insertion delay of the tree in hold
buffers, about 270 ps at the slow corner in ``kyl_llr_gen``. A first run of that unit with delays
counted from the port ran hold repair to its buffer limit and ended at −53 ps of hold slack at BC. The reference is the clock pin of the first
edge-triggered register that the timer lists. Inputs are driven by a ``BUFx2`` and outputs load
2 fF.

The reset input has no delay before placement, because its net is not buffered until then and
would make the reset tree a setup path of thousands of loads. ``reset_delay.tcl`` gives it the
delays of the data inputs before the resizer, the detailed placement, the timing repair after
placement and the clock tree. The flow writes it into the SDC of the clock tree stage, and every
later stage reads it from there. There are no timing exceptions. Every unit has the same
constraints.

Boundaries
----------

The port delays split each path between two units into three parts: the logic of the driving unit
from its register to the port, the wires of the top between the two ports, and the logic of the
receiving unit from the port to its register. Each layout meets its own part against a budget of
500 ps outside, so a port whose logic inside takes the whole remaining 1,950 ps would leave
nothing for the other unit. ``make pnr-boundaries`` therefore adds the two inner parts of every
such path and checks them against the period.

For an output port, the inner part is 2,450 ps less the port's budget outside and less its worst
setup slack at WC, and the same holds for an input. With the common budget of 500 ps on both
sides, the time left for the wires of the top is

   left = out_slack + in_slack − 1,450 ps

which must not be negative. The script takes the connections from the instances of ``kyl_top``, and
a signal that passes one of the top's OR gates counts as driven by the unit before the gate. The
gates themselves and the wires of the top are outside every layout, so the time left must hold
them. Each part is counted from the clock at the reference pin of its own unit, so the check holds
only if the top's clock tree reaches both reference pins at the same time (see Known limits).

A signal must also be registered in one of its two units (Kyllini-LDPC units, section Unit
boundaries), because neither layout sees the whole of a path that passes logic in both, and a sum
of two worst parts need not be a path. The figures of each layout therefore say, for every port
bus, what lies between the port and the unit's registers: only buffers and inverters (register),
some other cell on one bit at least (logic), or a path to a port on the other side (through). The
check fails every signal that is logic or through in both units. Every unit is laid out under the
same budget of 500 ps at every port, which is also the budget of synthesis.

Hold needs no such sum. Each unit meets hold with its ports at 20 ps outside, so the two parts of a
path between units are each at least 30 ps long at both corners, and together they are longer than
the 50 ps of hold uncertainty.

Results gives the worst signal between each pair of units.

Figures and targets
-------------------

``check_reports.py`` fails when ``6_figures.rpt``, the router's DRC report, the timing of the run,
or the final netlist, DEF or GDS is missing, or when a section of the figures lacks a path or a
count that it should hold. It then fails on any negative setup or hold slack at either corner, on any DRC violation,
and on any antenna violation. The flow itself stops with an error if a net is left unrouted.

.. list-table::
   :header-rows: 1

   * - Figure
     - Source
     - Target
   * - setup WNS and TNS at WC
     - ``report_checks -path_delay max -scenes WC``
     - no negative slack
   * - hold WNS and TNS at BC
     - ``report_checks -path_delay min -scenes BC``
     - no negative slack
   * - setup WNS at BC, hold WNS at WC
     - the same at the other corner
     - no negative slack
   * - cells, macros
     - ``report_cell_usage``, less fill cells, tap cells and macros
     - none
   * - area and utilisation
     - ``report_design_area``
     - none
   * - DRC violations
     - router's DRC report after detailed route
     - zero
   * - antenna violations (nets and pins)
     - ``check_antennas`` after fill
     - zero
   * - worst setup slack at WC of each port
     - ``find_timing_paths -from`` an input or ``-to`` an output
     - none, read by ``make pnr-boundaries``
   * - wall time and peak memory
     - ``/usr/bin/time -v`` around synthesis and layout, the largest single process
     - none

Parse check
-----------

``make lint`` also runs ``pnr-parse``, which reads each unit's ``config.mk`` through the flow and
then its ``constraint.sdc`` and ``reset_delay.tcl`` on the router against a netlist of one
register with the ports ``clk``, ``rst_n``, one data input and one output. It fails when a setting
or an SDC line does not parse, when a hook file is missing or incomplete, or when a port of the
stand-in netlist lacks a minimum or a maximum delay. It takes about three seconds a unit. It does
not check the unit's own port names, which only synthesis gives.

Results
-------

Every unit was laid out from the RTL of commit ``e636d53`` with ``make pnr UNIT=<unit>`` on two
cores (``PNR_CORES=2``), on a machine whose load average from other jobs was 14 to 16 on 8
cores, so the wall times are longer than those of an idle machine. Slacks are in ps after the
final extraction. Cells exclude fill and tap cells and macros, and include the buffers of the
layout. Wall time and peak memory cover synthesis and layout together. The layouts of
``kyl_hard_core`` and ``kyl_job_table`` are their first runs on this RTL, and the other units were
laid out again for this table.

.. list-table:: ``make pnr`` on the RTL of commit e636d53
   :header-rows: 1

   * - Unit
     - Setup WNS, TNS at WC
     - Hold WNS at BC
     - Setup WNS at BC, hold WNS at WC
     - Cells
     - Macros
     - Area, utilisation
     - DRC, antenna violations
     - Wall time, peak memory
   * - ``kyl_soft_core``
     - +831, 0
     - +12.6
     - +1,182, +39.6
     - 331,513
     - 346
     - 134,243 µm², 44 %
     - 0, 0
     - 43 min 41 s, 5.3 GB
   * - ``kyl_sched``
     - +53.6, 0
     - +6.2
     - +481, +43.6
     - 189,411
     - 0
     - 22,230 µm², 20 %
     - 0, 0
     - 26 min 26 s, 3.3 GB
   * - ``kyl_hard_core``
     - +975, 0
     - +5.7
     - +1,222, +59.0
     - 186,055
     - 48
     - 37,611 µm², 45 %
     - 0, 0
     - 10 min 27 s, 3.4 GB
   * - ``kyl_job_table``
     - +293, 0
     - +13.0
     - +548, +30.8
     - 106,512
     - 5
     - 14,467 µm², 8 %
     - 0, 0
     - 7 min 37 s, 2.0 GB
   * - ``kyl_llr_gen``
     - +605, 0
     - +2.2
     - +1,301, +45.0
     - 65,516
     - 0
     - 8,451 µm², 32 %
     - 0, 0
     - 7 min 4 s, 1.1 GB
   * - ``kyl_recovery``
     - +512, 0
     - +0.1
     - +1,229, +32.6
     - 58,908
     - 1
     - 8,381 µm², 47 %
     - 0, 0
     - 5 min 51 s, 1.0 GB
   * - ``kyl_post_check``
     - +1,048, 0
     - +1.7
     - +1,282, +27.2
     - 48,716
     - 0
     - 6,470 µm², 23 %
     - 0, 0
     - 4 min 25 s, 0.9 GB
   * - ``kyl_sense_buf``
     - +573, 0
     - +6.6
     - +1,022, +27.3
     - 32,448
     - 48
     - 139,327 µm², 41 %
     - 0, 0
     - 11 min 21 s, 2.4 GB
   * - ``kyl_profile_store``
     - +749, 0
     - +8.2
     - +1,110, +9.4
     - 27,730
     - 8
     - 31,290 µm², 37 %
     - 0, 0
     - 3 min 11 s, 0.8 GB
   * - ``kyl_hard_loader``
     - +1,078, 0
     - +3.0
     - +1,377, +45.3
     - 18,988
     - 0
     - 2,380 µm², 13 %
     - 0, 0
     - 2 min 12 s, 0.5 GB
   * - ``kyl_cpl``
     - +607, 0
     - +9.8
     - +1,189, +51.9
     - 16,848
     - 0
     - 2,090 µm², 52 %
     - 0, 0
     - 1 min 55 s, 0.5 GB
   * - ``kyl_ingest``
     - +1,038, 0
     - +4.1
     - +1,250, +48.9
     - 18,440
     - 0
     - 2,443 µm², 50 %
     - 0, 0
     - 2 min 0 s, 0.5 GB
   * - ``kyl_dma``
     - +837, 0
     - +2.2
     - +1,176, +14.0
     - 12,365
     - 0
     - 1,552 µm², 17 %
     - 0, 0
     - 2 min 1 s, 0.5 GB
   * - ``kyl_out_arb``
     - +821, 0
     - +7.8
     - +1,151, +45.4
     - 14,935
     - 0
     - 1,792 µm², 4 %
     - 0, 0
     - 3 min 0 s, 0.6 GB
   * - ``kyl_regs``
     - +906, 0
     - +4.6
     - +1,446, +49.2
     - 4,803
     - 0
     - 636 µm², 49 %
     - 0, 0
     - 1 min 26 s, 0.4 GB
   * - ``kyl_cfg_mgr``
     - +989, 0
     - +5.4
     - +1,226, +39.7
     - 4,861
     - 0
     - 590 µm², 11 %
     - 0, 0
     - 1 min 9 s, 0.4 GB

Every unit meets every target: setup and hold at both corners, no DRC violation and no antenna
violation. The thinnest margins are the hold slack of ``kyl_recovery`` at BC (+0.09 ps) and the
setup slack of the scheduler at WC (+53.6 ps).

The scheduler was laid out twice on this RTL, and the table gives the second run. The first run
missed setup at WC by 2.75 ps (TNS −6.08 ps) on four bits of ``soft_dispatch_job``, with +6.3 ps of
hold slack at BC and +36.0 ps at WC, 189,721 cells and 22,298 µm², in 17 min 32 s. Each failing path
ran through logic alone, from an input ``soft_eligible`` to ``soft_dispatch_job``, and the split
budgets of Boundaries leave such a path 950 ps inside the unit. The pin placer had spread the 128
eligibility inputs over all four edges, near the per-job logic that they also feed. The worst path
entered at the right end of the bottom edge, about 320 µm across and 236 µm up from the dispatch
outputs on the left edge. The repair after global route ended 12.6 ps short by its own estimate, and
stopped there because by its own measure further steps cost more area than the slack that they
gained was worth. The second run changes one setting. ``syn/pnr/kyl_sched/pins.tcl``, which the flow
reads before pin placement (``PRE_IO_PLACEMENT_TCL``), keeps the ``soft_eligible`` inputs on the
left edge between 170 and 300 µm, around the dispatch outputs. That run meets setup at WC with +53.6
ps, and its worst path is now the one of the hard cores, from ``job_class`` to
``hard_dispatch_job``. The constraint, the clock and the port budgets are those of the first run.

Three other settings came from runs on the RTL of commit ``8fa1433``. Hold repair aims 10 ps above
zero in ``kyl_cpl``, which missed hold at BC by 0.23 ps without it, and 20 ps above zero in
``kyl_job_table`` and ``kyl_soft_core``, which missed hold at WC by up to 9.8 ps.

The soft core's clock tree had 126.6 ps of skew when it was built (latency 529.0 to 655.6 ps).
Hold repair adds most of every layout's buffers (64,964 in ``kyl_soft_core`` and 9,562 in
``kyl_sched``), because hold is checked with the same 50 ps of clock uncertainty as setup, which
is more than the clock-to-output delay and logic of short register paths give at the fast corner.

Boundaries
^^^^^^^^^^

The figures of this section come from the layouts of the RTL of commit ``e636d53``, made before
the dispatch between the scheduler and the job table was registered. The split budgets that they
describe are no longer in the constraints, and those layouts have no port_logic figures, so the
check as it stands cannot run on them.

The scheduler (RTL of commit ``e637dea``) and the job table (commit ``783fdf9``) were laid out again
under the common budget, without the pin placement. The scheduler meets setup at WC by 130.5 ps and
hold by 5.6 ps at BC and 37.8 ps at WC, with 198,956 cells and 23,329 µm² in 11 min 27 s. The job
table meets setup at WC by 525.7 ps and hold by 13.8 ps at BC and 31.0 ps at WC, with 108,363
cells and 14,780 µm². Both have no DRC or antenna violation. Between the two units every one of
the 14 signals is registered in the driver, and the sum of the two inner parts leaves 74.1 ps
(``job_since``) to 1,767.2 ps for the wires of the top. The job table's first layout on this RTL
left −277.0 ps on ``now``, because the port took the count that every stamp of the table loads
and the path out of the unit took 1,127 ps. The port now has a copy of the count of its own.
``make pnr-boundaries`` needs the figures of all 16 units, so it was not run on these two alone.

``make pnr-boundaries`` checked 227 signals between 75 pairs of units, from the layouts above, all of
the RTL of commit ``e636d53``. Under the common budget of 500 ps at every port, five signals between
the scheduler and the job table overran the period, by up to 591 ps in layouts of the RTL of commit
``8fa1433``: the time stamp ``now`` (job table to scheduler) and the four dispatch signals
(scheduler to job table). Each of these is combinational on both sides, so the two layouts were
given split budgets. The scheduler's dispatch outputs keep 1,000 ps for the outside and the job
table's dispatch inputs 1,550 ps, so that 1,450 ps and 900 ps are left inside the two units. The
time stamp keeps 1,700 ps outside the job table and 850 ps outside the scheduler. The script reads
these budgets from ``PNR_PORT_BUDGETS`` in the Makefile, which must match the two ``constraint.sdc``
files.

With the split budgets those five signals fit, and so do ``core_free`` (hard core to scheduler) and
``job_since`` (job table to scheduler), which overran the period with the layouts of the RTL of
commit ``8fa1433``. One signal overruns it, so ``make pnr-boundaries`` fails: ``hard_eligible`` from
the job table to the scheduler, by 17.2 ps. Its input slack in the scheduler (+53.6 ps) is that of
the scheduler's worst path, which runs through logic alone to ``hard_dispatch_job``, so the sum
counts the 1,000 ps kept outside that output as if it were spent inside the scheduler. Added in
three parts from the job table's worst figures at both of its ports, the path from the job table
through the scheduler and back into the job table takes 570.8 ps, 896.4 ps and 607.0 ps, and leaves
375.8 ps for the two wires of the top. The script does not add such paths in three parts, and the
failure stands. With the first layout of the scheduler on this RTL the same signal would have
overrun the period by 27.9 ps. A third layout of the scheduler placed ``hard_eligible``,
``job_class`` and the hard dispatch outputs together on its right edge. It met setup at WC by
13.4 ps, but two signals then overran the period (``core_free`` by 135.5 ps and ``hard_eligible``
by 57.4 ps), so its settings were not kept. The input ``sb_rsp_valid`` of ``kyl_post_check`` has no timed path
inside that unit, so its signal is listed without a sum.

.. list-table:: ``make pnr-boundaries`` on the layouts of the RTL of commit e636d53
   :header-rows: 1

   * - Driver
     - Receiver
     - Worst signal
     - Output slack
     - Input slack
     - Left for the top
   * - ``kyl_cfg_mgr``
     - ``kyl_hard_core``
     - ``commit_profile``
     - +1,785
     - +1,646
     - +1,980
   * - ``kyl_cfg_mgr``
     - ``kyl_job_table``
     - ``cur_gen``
     - +1,577
     - +1,597
     - +1,724
   * - ``kyl_cfg_mgr``
     - ``kyl_profile_store``
     - ``store``
     - +1,786
     - +1,086
     - +1,422
   * - ``kyl_cfg_mgr``
     - ``kyl_regs``
     - ``tbl_req_refused``
     - +1,042
     - +1,428
     - +1,020
   * - ``kyl_cfg_mgr``
     - ``kyl_sched``
     - ``core_enabled``
     - +1,339
     - +348
     - +238
   * - ``kyl_cfg_mgr``
     - ``kyl_soft_core``
     - ``commit_profile``
     - +1,785
     - +1,614
     - +1,949
   * - ``kyl_cpl``
     - ``kyl_dma``
     - ``ring_wr_valid``
     - +1,734
     - +1,141
     - +1,425
   * - ``kyl_cpl``
     - ``kyl_job_table``
     - ``entry_ready``
     - +1,782
     - +810
     - +1,142
   * - ``kyl_cpl``
     - ``kyl_regs``
     - ``evt_completion``
     - +1,323
     - +928
     - +800
   * - ``kyl_dma``
     - ``kyl_cpl``
     - ``ring_wr_ready``
     - +891
     - +966
     - +408
   * - ``kyl_dma``
     - ``kyl_job_table``
     - ``out_done_valid``
     - +1,346
     - +481
     - +377
   * - ``kyl_dma``
     - ``kyl_post_check``
     - ``wr_ready``
     - +938
     - +1,090
     - +578
   * - ``kyl_dma``
     - ``kyl_regs``
     - ``evt_dma_error``
     - +1,094
     - +1,809
     - +1,453
   * - ``kyl_hard_core``
     - ``kyl_hard_loader``
     - ``load_ready``
     - +993
     - +1,198
     - +741
   * - ``kyl_hard_core``
     - ``kyl_job_table``
     - ``hard_result_valid``
     - +1,709
     - +409
     - +668
   * - ``kyl_hard_core``
     - ``kyl_out_arb``
     - ``core_out_valid``
     - +1,719
     - +821
     - +1,090
   * - ``kyl_hard_core``
     - ``kyl_profile_store``
     - ``fill_req``
     - +1,656
     - +749
     - +955
   * - ``kyl_hard_core``
     - ``kyl_sched``
     - ``core_free``
     - +1,006
     - +495
     - +51.7
   * - ``kyl_hard_loader``
     - ``kyl_hard_core``
     - ``load_valid``
     - +1,664
     - +1,103
     - +1,317
   * - ``kyl_hard_loader``
     - ``kyl_job_table``
     - ``launch_ready``
     - +1,298
     - +942
     - +790
   * - ``kyl_hard_loader``
     - ``kyl_sched``
     - ``core_load_start``
     - +1,808
     - +1,713
     - +2,071
   * - ``kyl_hard_loader``
     - ``kyl_sense_buf``
     - ``sb_req``
     - +1,753
     - +573
     - +876
   * - ``kyl_ingest``
     - ``kyl_recovery``
     - ``slot_done_valid``
     - +1,290
     - +591
     - +431
   * - ``kyl_ingest``
     - ``kyl_regs``
     - ``evt_read_error``
     - +1,268
     - +1,792
     - +1,610
   * - ``kyl_ingest``
     - ``kyl_sense_buf``
     - ``sb_req``
     - +1,755
     - +573
     - +878
   * - ``kyl_job_table``
     - ``kyl_cfg_mgr``
     - ``ref_inc_valid``
     - +1,031
     - +1,226
     - +807
   * - ``kyl_job_table``
     - ``kyl_cpl``
     - ``entry_valid``
     - +1,722
     - +1,217
     - +1,489
   * - ``kyl_job_table``
     - ``kyl_dma``
     - ``out_done_ready``
     - +422
     - +1,232
     - +204
   * - ``kyl_job_table``
     - ``kyl_hard_core``
     - ``hard_result_ready``
     - +336
     - +1,506
     - +392
   * - ``kyl_job_table``
     - ``kyl_hard_loader``
     - ``launch_valid``
     - +1,705
     - +1,384
     - +1,639
   * - ``kyl_job_table``
     - ``kyl_llr_gen``
     - ``llr_return_ready``
     - +393
     - +1,610
     - +553
   * - ``kyl_job_table``
     - ``kyl_profile_store``
     - ``retry_index``
     - +1,289
     - +774
     - +612
   * - ``kyl_job_table``
     - ``kyl_recovery``
     - ``read_done_ready``
     - +521
     - +1,226
     - +298
   * - ``kyl_job_table``
     - ``kyl_regs``
     - ``abort_refused``
     - +827
     - +1,697
     - +1,074
   * - ``kyl_job_table``
     - ``kyl_sched``
     - ``hard_eligible``
     - +1,379
     - +53.6
     - −17.2
   * - ``kyl_job_table``
     - ``kyl_soft_core``
     - ``soft_return_ready``
     - +388
     - +1,450
     - +388
   * - ``kyl_llr_gen``
     - ``kyl_cfg_mgr``
     - ``llr_core_pending``
     - +1,668
     - +1,707
     - +1,924
   * - ``kyl_llr_gen``
     - ``kyl_job_table``
     - ``llr_return_valid``
     - +1,715
     - +476
     - +740
   * - ``kyl_llr_gen``
     - ``kyl_sched``
     - ``llr_pending``
     - +1,668
     - +228
     - +445
   * - ``kyl_llr_gen``
     - ``kyl_sense_buf``
     - ``sb_req``
     - +1,486
     - +573
     - +610
   * - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - ``soft_load_desc``
     - +1,756
     - +845
     - +1,151
   * - ``kyl_out_arb``
     - ``kyl_hard_core``
     - ``core_out_ready``
     - +821
     - +1,008
     - +379
   * - ``kyl_out_arb``
     - ``kyl_post_check``
     - ``stream_hdr``
     - +1,666
     - +1,079
     - +1,295
   * - ``kyl_out_arb``
     - ``kyl_soft_core``
     - ``core_out_ready``
     - +821
     - +1,008
     - +379
   * - ``kyl_post_check``
     - ``kyl_dma``
     - ``wr_beats``
     - +1,764
     - +838
     - +1,151
   * - ``kyl_post_check``
     - ``kyl_out_arb``
     - ``stream_ready``
     - +1,125
     - +938
     - +613
   * - ``kyl_post_check``
     - ``kyl_sense_buf``
     - ``sb_req_valid``
     - +1,569
     - +671
     - +790
   * - ``kyl_profile_store``
     - ``kyl_cfg_mgr``
     - ``prof_hdr``
     - +1,684
     - +1,235
     - +1,469
   * - ``kyl_profile_store``
     - ``kyl_hard_core``
     - ``fill_req_ready``
     - +749
     - +1,163
     - +462
   * - ``kyl_profile_store``
     - ``kyl_hard_loader``
     - ``prof_hdr``
     - +1,684
     - +1,211
     - +1,444
   * - ``kyl_profile_store``
     - ``kyl_job_table``
     - ``retry_length``
     - +1,074
     - +960
     - +585
   * - ``kyl_profile_store``
     - ``kyl_llr_gen``
     - ``prof_hdr``
     - +1,684
     - +1,210
     - +1,444
   * - ``kyl_profile_store``
     - ``kyl_post_check``
     - ``prof_hdr``
     - +1,684
     - +1,048
     - +1,281
   * - ``kyl_profile_store``
     - ``kyl_soft_core``
     - ``fill_req_ready``
     - +749
     - +990
     - +289
   * - ``kyl_recovery``
     - ``kyl_ingest``
     - ``arm``
     - +1,280
     - +1,416
     - +1,246
   * - ``kyl_recovery``
     - ``kyl_job_table``
     - ``read_req_ready``
     - +983
     - +1,062
     - +594
   * - ``kyl_recovery``
     - ``kyl_regs``
     - ``evt_sense_req``
     - +1,316
     - +1,791
     - +1,657
   * - ``kyl_regs``
     - ``kyl_cfg_mgr``
     - ``tbl_req``
     - +1,727
     - +1,042
     - +1,319
   * - ``kyl_regs``
     - ``kyl_cpl``
     - ``ring_base``
     - +1,736
     - +607
     - +893
   * - ``kyl_regs``
     - ``kyl_job_table``
     - ``abort_job``
     - +1,789
     - +417
     - +755
   * - ``kyl_regs``
     - ``kyl_recovery``
     - ``slot_quota``
     - +1,749
     - +613
     - +912
   * - ``kyl_sched``
     - ``kyl_cfg_mgr``
     - ``dispatch_pending``
     - +1,674
     - +1,709
     - +1,932
   * - ``kyl_sched``
     - ``kyl_job_table``
     - ``hard_dispatch_job``
     - +53.6
     - +293
     - +447
   * - ``kyl_sched``
     - ``kyl_llr_gen``
     - ``cancel_req_ctx``
     - +1,792
     - +605
     - +947
   * - ``kyl_sched``
     - ``kyl_soft_core``
     - ``yield_ctx``
     - +1,791
     - +833
     - +1,174
   * - ``kyl_sense_buf``
     - ``kyl_hard_loader``
     - ``sb_req_ready``
     - +596
     - +1,292
     - +438
   * - ``kyl_sense_buf``
     - ``kyl_ingest``
     - ``sb_req_ready``
     - +596
     - +1,268
     - +414
   * - ``kyl_sense_buf``
     - ``kyl_llr_gen``
     - ``sb_req_ready``
     - +596
     - +1,268
     - +414
   * - ``kyl_sense_buf``
     - ``kyl_post_check``
     - ``sb_req_ready``
     - +596
     - +1,138
     - +283
   * - ``kyl_soft_core``
     - ``kyl_cfg_mgr``
     - ``soft_idle``
     - +1,063
     - +1,706
     - +1,319
   * - ``kyl_soft_core``
     - ``kyl_job_table``
     - ``soft_return_valid``
     - +1,627
     - +393
     - +570
   * - ``kyl_soft_core``
     - ``kyl_llr_gen``
     - ``soft_load_ready``
     - +883
     - +862
     - +295
   * - ``kyl_soft_core``
     - ``kyl_out_arb``
     - ``core_out_valid``
     - +1,749
     - +821
     - +1,120
   * - ``kyl_soft_core``
     - ``kyl_profile_store``
     - ``fill_req``
     - +1,491
     - +749
     - +790
   * - ``kyl_soft_core``
     - ``kyl_sched``
     - ``ctx_state``
     - +1,470
     - +58.1
     - +78.3

Known limits
------------

``kyl_top`` has not been assembled from its hardened units, so the wires of the top, its clock
tree and its OR gates are not laid out. A top with the cores as hardened blocks was not
attempted, for three reasons. Synthesis of ``kyl_top`` with the hard cores, the soft cores and the
LLR generator as black boxes (``SYNTH_BLACKBOXES="kyl_hard_core kyl_soft_core kyl_llr_gen" make
synth UNIT=kyl_top FILELIST=rtl/kyl_top.f``) gives 415,617 cells, 217,222 µm² and 62 macros
besides the nine boxes, twice the soft core, whose layout took 5.3 GB and 44 minutes on two cores here. Each
hard and soft core is also given its own ``CORE_ID``, which sets constants of its fill bus match
and of its result and output headers, so the top would need six hard-core and two soft-core
layouts rather than one of each. Finally, synthesis cannot keep ``kyl_job_table``,
``kyl_recovery`` or ``kyl_cpl`` as boxes, because they take type parameters.

The layouts of the hard and soft cores are made at their default ``CORE_ID`` (0 and 6). The other
instances differ only in those constants, and their layouts are not made.

The port delays and the boundary check assume that the top's clock tree reaches the reference
pin of every unit at the same time. The units' own trees have insertion delays of several hundred
picoseconds (529.0 to 655.6 ps in ``kyl_soft_core`` when its tree was built), which the top's tree would have to balance.

The time left between the job table and the scheduler is not met by the boundary check (see
Results), so the block is not yet shown to close at 400 MHz across its units.

The job table drives 8,864 input bits of the scheduler, and the output arbiter takes 5,131 input
bits. As separate layouts the job table and the arbiter are sized by their pins and end 8 % and
4 % full, and the top would have to route those buses between the units.
