Kyllini-LDPC layout
===================

Kyllini-LDPC holds about 1.7 million cells and 1,042 memory macros, far past the 40,000 cells
that a flat layout run can take on the project's machines. It is therefore laid out unit by unit,
one layout for each of the 17 modules that ``kyl_top`` instantiates. The six hard cores and the
two soft cores are laid out once each. ``kyl_parity`` is not yet instantiated in ``kyl_top`` and is
laid out on its own, ahead of its integration. ``syn/pnr/boundaries.py`` then checks every signal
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
     - 6 ``fakeregfile_128x64``
   * - ``kyl_recovery``
     - 2 ``fakeregfile_128x64``
   * - ``kyl_sense_buf``
     - 48 ``fakeram7_256x256``
   * - ``kyl_profile_store``
     - 8 ``fakeram7_2048x39``
   * - ``kyl_parity``
     - 64 ``fakeregfile_128x64``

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

which must not be negative. The script takes the connections from the instances of ``kyl_top``,
every signal of a concatenation included, and fails on a connection that it cannot resolve to
signals. A signal that passes one of the top's OR gates counts as driven by the unit before the
gate. The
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

Each unit was laid out with ``make pnr-unit PNR_UNIT=<unit>``, the target that
``make pnr UNIT=<unit>`` runs, on two cores (``PNR_CORES=2``) with up to two other layouts and the
simulations of other jobs beside it on 8 cores, so the wall times are longer than those of an idle
machine. Slacks are in ps after the final extraction. Cells exclude fill and tap cells and macros,
and include the buffers of the layout. Wall time and peak memory cover synthesis and layout
together. The layout settings and constraints are those of the present commit for every unit.

The second column names the commit that each layout was made from. The files that each unit's
synthesis elaborates at that commit are those of commit 418ebb6, the last change of the RTL.
Twelve units were laid out from commit 967f4ce, and their figures equal those of their layouts on
the release RTL. ``kyl_job_table`` and ``kyl_cfg_mgr`` were laid out from commit 574c2df,
``kyl_recovery`` from commit 4b6c5c7 and ``kyl_llr_gen`` from commit d59ee11, after the changes of
the job step's miscorrection count, the recovery unit's aborts and failed packets and the LLR
generator's kept and put-back loads. ``kyl_soft_core`` and ``kyl_profile_store`` were laid out from
commit 6d10daf, whose RTL is that of commit 418ebb6, after the change to one fill request line per
soft context and the drop of a freed context's request. The configuration manager's change after
the release is a comment, and its figures are those of its earlier layout. The other fifteen
units were laid out again from commit d81ac3b, whose files of each of them are those of its commit
in this table, for the boundary check below, and every figure of theirs but the wall time came out
as the table gives it.

.. list-table:: ``make pnr-unit`` on the RTL of commit 418ebb6
   :header-rows: 1

   * - Unit
     - Layout made from commit
     - Setup WNS, TNS at WC
     - Hold WNS at BC
     - Setup WNS at BC, hold WNS at WC
     - Cells
     - Macros
     - Area, utilisation
     - DRC, antenna violations
     - Wall time, peak memory
   * - ``kyl_soft_core``
     - 6d10daf
     - +848.5, 0
     - +4.5
     - +1,234, +40.3
     - 334,901
     - 346
     - 134,508 µm², 44 %
     - 0, 0
     - 11 min 6 s, 5.4 GB
   * - ``kyl_sched``
     - 967f4ce
     - +327.5, 0
     - +4.8
     - +1,155, +42
     - 220,397
     - 0
     - 26,222 µm², 20 %
     - 0, 0
     - 5 min 28 s, 3.7 GB
   * - ``kyl_hard_core``
     - 967f4ce
     - +1,048, 0
     - +5.9
     - +1,247, +13.5
     - 185,752
     - 48
     - 37,596 µm², 45 %
     - 0, 0
     - 5 min 33 s, 3.3 GB
   * - ``kyl_job_table``
     - 574c2df
     - +596.1, 0
     - +15.2
     - +1,091, +30.9
     - 127,568
     - 6
     - 17,729 µm², 8 %
     - 0, 0
     - 3 min 47 s, 2.5 GB
   * - ``kyl_llr_gen``
     - d59ee11
     - +599.3, 0
     - +3.7
     - +1,295, +41.4
     - 66,824
     - 0
     - 8,530 µm², 31 %
     - 0, 0
     - 1 min 48 s, 1.2 GB
   * - ``kyl_recovery``
     - 4b6c5c7
     - +499.9, 0
     - +7.8
     - +1,236, +23.8
     - 66,426
     - 2
     - 9,508 µm², 47 %
     - 0, 0
     - 1 min 50 s, 1.1 GB
   * - ``kyl_post_check``
     - 967f4ce
     - +962.9, 0
     - +2.4
     - +1,464, +40.8
     - 54,504
     - 0
     - 7,369 µm², 23 %
     - 0, 0
     - 1 min 25 s, 1 GB
   * - ``kyl_sense_buf``
     - 967f4ce
     - +1,020, 0
     - +1.1
     - +1,586, +37.2
     - 37,270
     - 48
     - 139,839 µm², 41 %
     - 0, 0
     - 4 min 13 s, 2.5 GB
   * - ``kyl_profile_store``
     - 6d10daf
     - +1,010, 0
     - +7.3
     - +1,472, +17.5
     - 28,467
     - 8
     - 31,339 µm², 37 %
     - 0, 0
     - 1 min 27 s, 0.8 GB
   * - ``kyl_track``
     - 967f4ce
     - +830, 0
     - +7.3
     - +1,498, +14.2
     - 21,938
     - 2
     - 3,515 µm², 28 %
     - 0, 0
     - 1 min 5 s, 0.6 GB
   * - ``kyl_out_arb``
     - 967f4ce
     - +1,187, 0
     - +7.7
     - +1,580, +58.4
     - 19,929
     - 0
     - 2,439 µm², 4 %
     - 0, 0
     - 0 min 56 s, 0.8 GB
   * - ``kyl_hard_loader``
     - 967f4ce
     - +1,169, 0
     - +2.4
     - +1,569, +38.1
     - 19,442
     - 0
     - 2,399 µm², 13 %
     - 0, 0
     - 0 min 51 s, 0.5 GB
   * - ``kyl_ingest``
     - 967f4ce
     - +1,295, 0
     - +3.9
     - +1,374, +48.4
     - 18,244
     - 0
     - 2,446 µm², 50 %
     - 0, 0
     - 0 min 51 s, 0.5 GB
   * - ``kyl_cpl``
     - 967f4ce
     - +738.6, 0
     - +10
     - +1,227, +53.9
     - 16,840
     - 0
     - 2,089 µm², 52 %
     - 0, 0
     - 0 min 51 s, 0.5 GB
   * - ``kyl_dma``
     - 967f4ce
     - +754.4, 0
     - +3.1
     - +1,154, +44.5
     - 13,719
     - 0
     - 1,665 µm², 17 %
     - 0, 0
     - 0 min 43 s, 0.5 GB
   * - ``kyl_regs``
     - 967f4ce
     - +623, 0
     - +7.1
     - +1,295, +48.9
     - 9,668
     - 0
     - 1,153 µm², 28 %
     - 0, 0
     - 0 min 44 s, 0.4 GB
   * - ``kyl_cfg_mgr``
     - 574c2df
     - +1,142, 0
     - +4.1
     - +1,556, +46.8
     - 5,510
     - 0
     - 708 µm², 11 %
     - 0, 0
     - 0 min 40 s, 0.4 GB

   * - ``kyl_parity`` (not in ``kyl_top``)
     - 067adab
     - +1,082, 0
     - +7.7
     - +1,482, +53.2
     - 26,421
     - 64
     - 21,482 µm², 43 %
     - 0, 0
     - 2 min 0 s, 0.9 GB

Every unit meets every target: setup and hold at both corners, no DRC violation and no antenna
violation. The thinnest margins are the hold slacks at BC of ``kyl_sense_buf`` (+1.1 ps) and
``kyl_dma`` (+3.1 ps), the hold slack at WC of ``kyl_hard_core`` (+13.5 ps) and the setup slack of
the scheduler at WC (+327.5 ps). The four units whose RTL changed after the release met every
target at the first run, with their settings unchanged.

``kyl_regs`` has a larger core than the other small units (``CORE_UTILIZATION`` 20), because its
registered answers raised its port bits to 2,643. Hold repair aims 10 ps above zero in
``kyl_cpl`` and ``kyl_out_arb``, which missed hold at BC by 0.23 ps and 0.05 ps without it, and
20 ps above zero in ``kyl_job_table`` and ``kyl_soft_core``, which missed hold at WC by up to
9.8 ps.

The soft core's clock tree had 196.0 ps of skew when it was built (latency 524.8 to 720.7 ps).
Hold repair adds most of every layout's buffers (67,684 in ``kyl_soft_core`` and 13,922 in
``kyl_sched``), because hold is checked with the same 50 ps of clock uncertainty as setup, which
is more than the clock-to-output delay and logic of short register paths give at the fast corner.

``kyl_parity`` was laid out from commit 067adab on two cores, on its RTL of commit 597780b, which
has not changed since. Its worst setup path runs from
``free_job`` through the record lookup to an added count. Its port figures give a register at
every output and at ``stream_data``, ``stream_hdr``, ``stream_last``, ``check_in_valid`` and
``check_in_data``, which are the sides that the boundary table of Kyllini-LDPC units, section Unit
boundaries, gives the unit for its integration.

Boundaries
^^^^^^^^^^

``make pnr-boundaries`` checked 244 signals between 81 pairs of units from the layouts above, all
under the common budget of 500 ps at every port. The check passes. No signal overruns the period:
the least left for the wires of the top is 232.8 ps (``job_since``, job table to scheduler), then
480.9 ps (``hard_eligible``, job table to scheduler). Every signal is registered in one of its two
units at least, and the side that the figures give agrees with the units document. Every input
between two units has a timed path inside its unit, so every signal has a sum. The idle outputs of
the hard cores and the loader's ``load_pending``, which reach the configuration manager in
concatenations, pass logic in their drivers and enter registers of the configuration manager.

.. list-table:: ``make pnr-boundaries`` on the layouts of the Results section, worst signal of each
   pair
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
     - +1,786.6
     - +1,637.4
     - +1,974.0
   * - ``kyl_cfg_mgr``
     - ``kyl_job_table``
     - ``cur_gen``
     - +1,774.4
     - +1,648.9
     - +1,973.3
   * - ``kyl_cfg_mgr``
     - ``kyl_profile_store``
     - ``store``
     - +1,751.0
     - +1,150.7
     - +1,451.8
   * - ``kyl_cfg_mgr``
     - ``kyl_regs``
     - ``tbl_req_ack``
     - +1,793.3
     - +1,146.2
     - +1,489.6
   * - ``kyl_cfg_mgr``
     - ``kyl_sched``
     - ``core_draining``
     - +1,790.5
     - +877.5
     - +1,218.0
   * - ``kyl_cfg_mgr``
     - ``kyl_soft_core``
     - ``commit_profile``
     - +1,786.6
     - +1,599.5
     - +1,936.1
   * - ``kyl_cpl``
     - ``kyl_dma``
     - ``ring_wr_valid``
     - +1,735.3
     - +924.4
     - +1,209.7
   * - ``kyl_cpl``
     - ``kyl_job_table``
     - ``entry_ready``
     - +1,775.1
     - +848.2
     - +1,173.4
   * - ``kyl_cpl``
     - ``kyl_regs``
     - ``evt_completion``
     - +1,333.2
     - +1,787.8
     - +1,671.0
   * - ``kyl_dma``
     - ``kyl_cpl``
     - ``ring_wr_ready``
     - +1,738.8
     - +924.2
     - +1,213.0
   * - ``kyl_dma``
     - ``kyl_job_table``
     - ``out_done``
     - +1,429.7
     - +1,710.1
     - +1,689.9
   * - ``kyl_dma``
     - ``kyl_post_check``
     - ``wr_ready``
     - +1,786.9
     - +1,131.2
     - +1,468.1
   * - ``kyl_dma``
     - ``kyl_regs``
     - ``evt_dma_error``
     - +829.8
     - +1,781.0
     - +1,160.7
   * - ``kyl_hard_core``
     - ``kyl_cfg_mgr``
     - ``hard_idle``
     - +1,048.5
     - +1,789.5
     - +1,388.0
   * - ``kyl_hard_core``
     - ``kyl_hard_loader``
     - ``load_ready``
     - +1,654.4
     - +1,175.0
     - +1,379.4
   * - ``kyl_hard_core``
     - ``kyl_job_table``
     - ``hard_result``
     - +1,453.5
     - +1,526.1
     - +1,529.7
   * - ``kyl_hard_core``
     - ``kyl_out_arb``
     - ``core_out_valid``
     - +1,746.8
     - +1,200.6
     - +1,497.4
   * - ``kyl_hard_core``
     - ``kyl_profile_store``
     - ``fill_req``
     - +1,623.2
     - +1,708.7
     - +1,881.9
   * - ``kyl_hard_core``
     - ``kyl_sched``
     - ``core_free``
     - +1,721.7
     - +1,314.2
     - +1,585.9
   * - ``kyl_hard_loader``
     - ``kyl_cfg_mgr``
     - ``load_pending``
     - +1,685.2
     - +1,789.7
     - +2,025.0
   * - ``kyl_hard_loader``
     - ``kyl_hard_core``
     - ``load_valid``
     - +1,782.0
     - +1,048.8
     - +1,380.8
   * - ``kyl_hard_loader``
     - ``kyl_job_table``
     - ``launch_ready``
     - +1,789.3
     - +981.8
     - +1,321.1
   * - ``kyl_hard_loader``
     - ``kyl_sched``
     - ``core_load_start``
     - +1,793.7
     - +1,697.9
     - +2,041.6
   * - ``kyl_hard_loader``
     - ``kyl_sense_buf``
     - ``sb_req``
     - +1,748.4
     - +1,628.7
     - +1,927.1
   * - ``kyl_ingest``
     - ``kyl_recovery``
     - ``slot_done``
     - +1,767.2
     - +499.9
     - +817.0
   * - ``kyl_ingest``
     - ``kyl_regs``
     - ``evt_tag_drop``
     - +1,296.2
     - +1,782.8
     - +1,629.0
   * - ``kyl_ingest``
     - ``kyl_sense_buf``
     - ``sb_req``
     - +1,745.0
     - +1,628.7
     - +1,923.7
   * - ``kyl_job_table``
     - ``kyl_cfg_mgr``
     - ``ref_inc_valid``
     - +763.2
     - +1,797.7
     - +1,110.9
   * - ``kyl_job_table``
     - ``kyl_cpl``
     - ``entry_valid``
     - +1,706.3
     - +1,114.9
     - +1,371.3
   * - ``kyl_job_table``
     - ``kyl_dma``
     - ``out_done_ready``
     - +1,728.9
     - +1,210.6
     - +1,489.5
   * - ``kyl_job_table``
     - ``kyl_hard_core``
     - ``hard_result_ready``
     - +1,421.2
     - +1,481.7
     - +1,453.0
   * - ``kyl_job_table``
     - ``kyl_hard_loader``
     - ``launch_data``
     - +1,562.1
     - +1,510.2
     - +1,622.4
   * - ``kyl_job_table``
     - ``kyl_llr_gen``
     - ``soft_launch``
     - +1,512.3
     - +1,187.7
     - +1,250.0
   * - ``kyl_job_table``
     - ``kyl_profile_store``
     - ``retry_index``
     - +1,698.3
     - +1,127.8
     - +1,376.1
   * - ``kyl_job_table``
     - ``kyl_recovery``
     - ``read_req``
     - +1,566.1
     - +546.9
     - +663.0
   * - ``kyl_job_table``
     - ``kyl_regs``
     - ``evt_rejected``
     - +752.1
     - +1,782.6
     - +1,084.7
   * - ``kyl_job_table``
     - ``kyl_sched``
     - ``job_since``
     - +1,343.8
     - +338.9
     - +232.8
   * - ``kyl_job_table``
     - ``kyl_soft_core``
     - ``soft_result_ready``
     - +1,638.6
     - +1,508.8
     - +1,697.4
   * - ``kyl_job_table``
     - ``kyl_track``
     - ``track_sample_valid``
     - +1,111.3
     - +1,764.1
     - +1,425.3
   * - ``kyl_llr_gen``
     - ``kyl_cfg_mgr``
     - ``llr_core_pending``
     - +1,787.1
     - +1,789.7
     - +2,126.8
   * - ``kyl_llr_gen``
     - ``kyl_job_table``
     - ``soft_launch_ready``
     - +1,772.0
     - +1,150.7
     - +1,472.7
   * - ``kyl_llr_gen``
     - ``kyl_sched``
     - ``llr_pending``
     - +1,787.1
     - +810.3
     - +1,147.3
   * - ``kyl_llr_gen``
     - ``kyl_sense_buf``
     - ``sb_req_valid``
     - +1,394.1
     - +1,714.7
     - +1,658.8
   * - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - ``soft_cancel_ctx``
     - +1,758.3
     - +859.3
     - +1,167.6
   * - ``kyl_out_arb``
     - ``kyl_hard_core``
     - ``core_out_ready``
     - +1,770.9
     - +1,129.8
     - +1,450.8
   * - ``kyl_out_arb``
     - ``kyl_post_check``
     - ``stream_hdr``
     - +1,664.8
     - +1,042.9
     - +1,257.7
   * - ``kyl_out_arb``
     - ``kyl_soft_core``
     - ``core_out_ready``
     - +1,770.9
     - +897.7
     - +1,218.6
   * - ``kyl_post_check``
     - ``kyl_dma``
     - ``wr_beats``
     - +1,767.3
     - +754.4
     - +1,071.8
   * - ``kyl_post_check``
     - ``kyl_out_arb``
     - ``stream_ready``
     - +1,777.2
     - +1,191.3
     - +1,518.5
   * - ``kyl_post_check``
     - ``kyl_sense_buf``
     - ``sb_req_valid``
     - +1,495.7
     - +1,714.7
     - +1,760.5
   * - ``kyl_profile_store``
     - ``kyl_cfg_mgr``
     - ``prof_hdr``
     - +1,680.8
     - +1,260.8
     - +1,491.6
   * - ``kyl_profile_store``
     - ``kyl_hard_core``
     - ``fill_word``
     - +1,729.4
     - +1,117.8
     - +1,397.3
   * - ``kyl_profile_store``
     - ``kyl_hard_loader``
     - ``prof_hdr``
     - +1,680.8
     - +1,169.2
     - +1,400.0
   * - ``kyl_profile_store``
     - ``kyl_job_table``
     - ``retry_lengths``
     - +1,753.6
     - +752.1
     - +1,055.7
   * - ``kyl_profile_store``
     - ``kyl_llr_gen``
     - ``prof_hdr``
     - +1,680.8
     - +1,211.7
     - +1,442.6
   * - ``kyl_profile_store``
     - ``kyl_post_check``
     - ``prof_hdr``
     - +1,680.8
     - +1,092.8
     - +1,323.6
   * - ``kyl_profile_store``
     - ``kyl_soft_core``
     - ``fill_word``
     - +1,729.4
     - +1,016.0
     - +1,295.5
   * - ``kyl_recovery``
     - ``kyl_ingest``
     - ``arm``
     - +1,273.5
     - +1,793.1
     - +1,616.7
   * - ``kyl_recovery``
     - ``kyl_job_table``
     - ``read_req_ready``
     - +1,784.6
     - +1,136.5
     - +1,471.1
   * - ``kyl_recovery``
     - ``kyl_regs``
     - ``evt_sense_req``
     - +1,296.0
     - +1,784.0
     - +1,630.0
   * - ``kyl_regs``
     - ``kyl_cfg_mgr``
     - ``tbl_req``
     - +1,714.7
     - +1,145.5
     - +1,410.2
   * - ``kyl_regs``
     - ``kyl_cpl``
     - ``ring_base``
     - +1,688.6
     - +738.6
     - +977.3
   * - ``kyl_regs``
     - ``kyl_job_table``
     - ``abort_job``
     - +1,779.6
     - +596.1
     - +925.7
   * - ``kyl_regs``
     - ``kyl_recovery``
     - ``slot_quota``
     - +1,751.8
     - +553.2
     - +855.0
   * - ``kyl_regs``
     - ``kyl_track``
     - ``shift_wr_group``
     - +1,780.4
     - +1,046.1
     - +1,376.6
   * - ``kyl_sched``
     - ``kyl_cfg_mgr``
     - ``dispatch_pending``
     - +1,715.8
     - +1,791.3
     - +2,057.0
   * - ``kyl_sched``
     - ``kyl_job_table``
     - ``soft_dispatch_job``
     - +1,715.4
     - +683.5
     - +948.9
   * - ``kyl_sched``
     - ``kyl_llr_gen``
     - ``cancel_req_ctx``
     - +1,781.8
     - +599.3
     - +931.0
   * - ``kyl_sched``
     - ``kyl_soft_core``
     - ``yield_valid``
     - +1,763.4
     - +848.5
     - +1,161.9
   * - ``kyl_sense_buf``
     - ``kyl_hard_loader``
     - ``sb_req_ready``
     - +1,644.5
     - +1,289.1
     - +1,483.6
   * - ``kyl_sense_buf``
     - ``kyl_ingest``
     - ``sb_req_ready``
     - +1,644.5
     - +1,294.7
     - +1,489.2
   * - ``kyl_sense_buf``
     - ``kyl_llr_gen``
     - ``sb_rsp_valid``
     - +1,703.9
     - +1,007.4
     - +1,261.3
   * - ``kyl_sense_buf``
     - ``kyl_post_check``
     - ``sb_rsp_data``
     - +1,451.7
     - +1,067.9
     - +1,069.7
   * - ``kyl_soft_core``
     - ``kyl_cfg_mgr``
     - ``soft_idle``
     - +1,011.2
     - +1,789.5
     - +1,350.7
   * - ``kyl_soft_core``
     - ``kyl_job_table``
     - ``soft_result``
     - +1,514.1
     - +1,716.0
     - +1,780.2
   * - ``kyl_soft_core``
     - ``kyl_llr_gen``
     - ``soft_load_ready``
     - +1,723.2
     - +723.2
     - +996.4
   * - ``kyl_soft_core``
     - ``kyl_out_arb``
     - ``core_out_valid``
     - +1,764.4
     - +1,200.6
     - +1,514.9
   * - ``kyl_soft_core``
     - ``kyl_profile_store``
     - ``fill_req``
     - +1,690.7
     - +1,708.7
     - +1,949.4
   * - ``kyl_soft_core``
     - ``kyl_sched``
     - ``ctx_state``
     - +1,658.9
     - +359.4
     - +568.3
   * - ``kyl_track``
     - ``kyl_job_table``
     - ``group_shift``
     - +1,672.7
     - +1,220.1
     - +1,442.8
   * - ``kyl_track``
     - ``kyl_regs``
     - ``evt_track_sample``
     - +1,792.7
     - +623.0
     - +965.7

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

``kyl_parity`` is laid out alone. ``make pnr-boundaries`` takes its units from the instances of
``kyl_top``, so it checks none of the unit's signals until the unit is integrated.

The boundary check passes (see Results), but it sums the port figures of separate layouts. The
block is therefore shown to close at 400 MHz across its units only under the assumption above,
and not on an assembled top.

The job table drives 8,864 input bits of the scheduler, and the output arbiter takes 5,131 input
bits. As separate layouts the job table and the arbiter are sized by their pins and end 8 % and
4 % full, and the top would have to route those buses between the units.
