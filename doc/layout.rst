Kyllini-LDPC layout
===================

Kyllini-LDPC holds about 1.7 million cells and 1,042 memory macros, far past the 40,000 cells
that a flat layout run can take on the project's machines. It is therefore laid out unit by unit,
one layout for each of the 16 modules that ``kyl_top`` instantiates. The six hard cores and the
two soft cores are laid out once each. ``syn/pnr/boundaries.py`` then checks every signal
between two units against one clock period from the port figures of both layouts (see
Boundaries).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Memory macros
     - Port bits
   * - ``kyl_soft_core``
     - 207,598
     - 346
     - 2,268
   * - ``kyl_sched``
     - 182,890
     - none
     - 9,070
   * - ``kyl_hard_core``
     - 142,390
     - 48
     - 1,415
   * - ``kyl_job_table``
     - 61,972
     - 5
     - 11,570
   * - ``kyl_llr_gen``
     - 46,196
     - none
     - 4,911
   * - ``kyl_recovery``
     - 45,869
     - 1
     - 458
   * - ``kyl_post_check``
     - 31,262
     - none
     - 3,586
   * - ``kyl_sense_buf``
     - 17,371
     - 48
     - 4,166
   * - ``kyl_profile_store``
     - 17,080
     - 8
     - 3,158
   * - ``kyl_hard_loader``
     - 12,681
     - none
     - 2,923
   * - ``kyl_cpl``
     - 11,173
     - none
     - 1,029
   * - ``kyl_ingest``
     - 10,577
     - none
     - 1,105
   * - ``kyl_dma``
     - 7,560
     - none
     - 2,091
   * - ``kyl_out_arb``
     - 6,590
     - none
     - 5,780
   * - ``kyl_regs``
     - 3,486
     - none
     - 474
   * - ``kyl_cfg_mgr``
     - 2,933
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
     - timing at each corner, the worst setup slack at WC of each port, area, cell usage and
       antenna check after the final extraction, into ``6_figures.rpt``
   * - ``syn/pnr/check_reports.py``
     - reads the figures, the router's DRC report and the run's wall time and peak memory, writes
       ``build/pnr/<unit>/summary.txt`` and checks the targets
   * - ``syn/pnr/boundaries.py``
     - reads the port figures of every unit and the instances of ``kyl_top``, writes
       ``build/pnr/boundaries.txt`` and checks every signal between two units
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
them. The sum is also how a path that is combinational in both units is timed: neither layout sees the whole
path, and only the sum of their two parts is checked. Each part is counted from the clock at the
reference pin of its own unit, so the check holds only if the top's clock tree reaches both
reference pins at the same time (see Known limits).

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

Each unit was laid out with ``make pnr UNIT=<unit>`` on two cores (``PNR_CORES=2``), from the
RTL of commit ``8fa1433``, on a machine that other jobs loaded with 13 to 39 runnable processes on
8 cores, so the wall times are several times those of an idle machine. Slacks are in ps after the
final extraction. Cells exclude fill and tap cells and macros, and include the buffers of the
layout. Wall time and peak memory cover synthesis and layout together.

.. list-table::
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
     - +873, 0
     - +10.8
     - +1,206, +29.9
     - 336,988
     - 346
     - 134,645 µm², 44 %
     - 0, 0
     - 68 min 2 s, 5.4 GB
   * - ``kyl_sched``
     - +8.8, 0
     - +5.5
     - +477, +43.2
     - 190,629
     - 0
     - 22,395 µm², 20 %
     - 0, 0
     - 18 min 26 s, 3.3 GB
   * - ``kyl_hard_core``
     - +908, 0
     - +6.2
     - +1,235, +34.7
     - 185,554
     - 48
     - 37,681 µm², 45 %
     - 0, 0
     - 14 min 27 s, 3.3 GB
   * - ``kyl_job_table``
     - +185, 0
     - +17.1
     - +429, +17.4
     - 106,137
     - 5
     - 14,535 µm², 8 %
     - 0, 0
     - 9 min 7 s, 2.1 GB
   * - ``kyl_llr_gen``
     - +608, 0
     - +3.1
     - +1,272, +45.4
     - 65,891
     - 0
     - 8,419 µm², 31 %
     - 0, 0
     - 4 min 27 s, 1.2 GB
   * - ``kyl_recovery``
     - +596, 0
     - +7.4
     - +1,221, +33.0
     - 60,424
     - 1
     - 8,474 µm², 48 %
     - 0, 0
     - 8 min 5 s, 1 GB
   * - ``kyl_post_check``
     - +618, 0
     - +1.6
     - +1,288, +46.0
     - 47,496
     - 0
     - 6,272 µm², 23 %
     - 0, 0
     - 5 min 52 s, 0.8 GB
   * - ``kyl_sense_buf``
     - +573, 0
     - +6.6
     - +1,022, +27.3
     - 32,448
     - 48
     - 139,327 µm², 41 %
     - 0, 0
     - 14 min 25 s, 2.4 GB
   * - ``kyl_profile_store``
     - +732, 0
     - +8.2
     - +1,102, +26.7
     - 27,477
     - 8
     - 30,995 µm², 36 %
     - 0, 0
     - 3 min 34 s, 0.8 GB
   * - ``kyl_hard_loader``
     - +1,078, 0
     - +3.0
     - +1,377, +45.3
     - 18,988
     - 0
     - 2,380 µm², 13 %
     - 0, 0
     - 1 min 54 s, 0.5 GB
   * - ``kyl_cpl``
     - +607, 0
     - +9.8
     - +1,189, +51.9
     - 16,848
     - 0
     - 2,090 µm², 52 %
     - 0, 0
     - 1 min 29 s, 0.5 GB
   * - ``kyl_ingest``
     - +1,229, 0
     - +4.0
     - +1,344, +42.6
     - 16,031
     - 0
     - 2,211 µm², 52 %
     - 0, 0
     - 1 min 38 s, 0.5 GB
   * - ``kyl_dma``
     - +831, 0
     - +2.0
     - +1,177, +12.9
     - 12,669
     - 0
     - 1,560 µm², 17 %
     - 0, 0
     - 1 min 30 s, 0.5 GB
   * - ``kyl_out_arb``
     - +646, 0
     - +7.7
     - +1,062, +52.2
     - 15,085
     - 0
     - 1,795 µm², 4 %
     - 0, 0
     - 2 min 34 s, 0.7 GB
   * - ``kyl_regs``
     - +906, 0
     - +4.6
     - +1,446, +49.2
     - 4,803
     - 0
     - 636 µm², 49 %
     - 0, 0
     - 1 min 8 s, 0.4 GB
   * - ``kyl_cfg_mgr``
     - +1,049, 0
     - +5.8
     - +1,257, +39.5
     - 4,818
     - 0
     - 586 µm², 11 %
     - 0, 0
     - 1 min 10 s, 0.4 GB

Every unit meets every target: setup and hold at both corners, no DRC violation and no antenna
violation. Three units needed a second run. ``kyl_cpl`` missed hold at BC by 0.23 ps on two
endpoints of its queue and meets it with hold repair aiming 10 ps above zero. The scheduler and the
job table were laid out again with the split budgets of Boundaries, and the job table then missed
hold at WC by 9.8 ps on one register (``s2_outcome``) until its hold repair also aimed 20 ps above
zero. Under the common budget alone the scheduler had +202 ps of setup slack at WC and the job
table +442 ps, and with the split budgets +8.8 ps and +185 ps.

The wall time of the soft core includes about two minutes of an abstract step
(``generate_abstract``) that was stopped, because no layout here uses the abstracts.

Three units were laid out again on the RTL of commit ``e636d53``, which changed the scheduler's
protection rule and added its age limit, gave the job table's totals a stage of their own and
rewrote register forms of the hard core without changing their behaviour. Slacks are in ps as
above.

.. list-table::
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
   * - ``kyl_sched``
     - −2.75, −6.08 (not met)
     - +6.3
     - +452, +36.0
     - 189,721
     - 0
     - 22,298 µm², 20 %
     - 0, 0
     - 17 min 32 s, 3.3 GB

The scheduler misses setup at WC by 2.75 ps on that RTL, where it had +8.8 ps on the RTL of
commit ``8fa1433``, so ``make pnr UNIT=kyl_sched`` fails. Its margin under the split budgets was
already thin, and the failing paths have not been analysed.

The soft core now meets hold at WC, which it missed by 8.5 ps and then 5.9 ps in two earlier runs
whose estimates took the platform's layer values (see Flow). Its clock tree had 289 ps of skew when
it was built (latency 403 to 692 ps), so the registers ``u_post.load_llr_q`` that take
``load_llr`` directly are clocked far later than the reference pin of the port delays, and their
inputs carry long chains of hold buffers. Hold repair adds most of every layout's
buffers (68,578 in ``kyl_soft_core`` and 10,261 in ``kyl_sched``), because hold is checked with the
same 50 ps of clock uncertainty as setup, which is more than the clock-to-output delay and logic of
short register paths give at the fast corner.

Boundaries
^^^^^^^^^^

``make pnr-boundaries`` checks 227 signals between 75 pairs of units, from the layouts above.
Under the common budget of 500 ps at every port, five signals between the scheduler and the job
table overran the period, by up to 591 ps: the time stamp ``now`` (job table to scheduler) and the
four dispatch signals (scheduler to job table). Each of these is combinational on both sides, so
the two layouts were given split budgets. The scheduler's dispatch outputs keep 1,000 ps for the
outside and the job table's dispatch inputs 1,550 ps, so that 1,450 ps and 900 ps are left inside
the two units. The time stamp keeps 1,700 ps outside the job table and 850 ps outside the
scheduler. The script reads these budgets from ``PNR_PORT_BUDGETS`` in the Makefile, which must
match the two ``constraint.sdc`` files.

With the split budgets those five signals fit, but two others now overrun the period, so ``make
pnr-boundaries`` fails. In the second layout of the scheduler the inputs ``core_free`` and
``job_since`` lost slack (861.6 to 334.1 ps and 235.5 to 168.7 ps), so the hard core's
``core_free`` now reaches the scheduler 96.5 ps late and the job table's ``job_since`` 19.0 ps
late. The input ``sb_rsp_valid`` of ``kyl_post_check`` has no timed path inside that unit, so its
signal is listed without a sum.

.. list-table::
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
     - +1,775
     - +1,641
     - +1,965
   * - ``kyl_cfg_mgr``
     - ``kyl_job_table``
     - ``cur_bank``
     - +1,440
     - +1,604
     - +1,595
   * - ``kyl_cfg_mgr``
     - ``kyl_profile_store``
     - ``store``
     - +1,755
     - +969
     - +1,274
   * - ``kyl_cfg_mgr``
     - ``kyl_regs``
     - ``tbl_req_refused``
     - +1,084
     - +1,428
     - +1,062
   * - ``kyl_cfg_mgr``
     - ``kyl_sched``
     - ``core_enabled``
     - +1,270
     - +279
     - +99
   * - ``kyl_cfg_mgr``
     - ``kyl_soft_core``
     - ``commit_profile``
     - +1,775
     - +1,617
     - +1,942
   * - ``kyl_cpl``
     - ``kyl_dma``
     - ``ring_wr_valid``
     - +1,734
     - +1,085
     - +1,369
   * - ``kyl_cpl``
     - ``kyl_job_table``
     - ``entry_ready``
     - +1,782
     - +797
     - +1,129
   * - ``kyl_cpl``
     - ``kyl_regs``
     - ``evt_completion``
     - +1,323
     - +928
     - +800
   * - ``kyl_dma``
     - ``kyl_cpl``
     - ``ring_wr_ready``
     - +1,085
     - +966
     - +602
   * - ``kyl_dma``
     - ``kyl_job_table``
     - ``out_done_valid``
     - +1,344
     - +441
     - +335
   * - ``kyl_dma``
     - ``kyl_post_check``
     - ``wr_ready``
     - +883
     - +1,042
     - +476
   * - ``kyl_dma``
     - ``kyl_regs``
     - ``evt_dma_error``
     - +996
     - +1,809
     - +1,355
   * - ``kyl_hard_core``
     - ``kyl_hard_loader``
     - ``load_ready``
     - +1,041
     - +1,198
     - +789
   * - ``kyl_hard_core``
     - ``kyl_job_table``
     - ``hard_result_valid``
     - +1,703
     - +352
     - +605
   * - ``kyl_hard_core``
     - ``kyl_out_arb``
     - ``core_out_valid``
     - +1,754
     - +646
     - +950
   * - ``kyl_hard_core``
     - ``kyl_profile_store``
     - ``fill_req``
     - +1,659
     - +732
     - +941
   * - ``kyl_hard_core``
     - ``kyl_sched``
     - ``core_free``
     - +1,019
     - +334
     - −96
   * - ``kyl_hard_loader``
     - ``kyl_hard_core``
     - ``load_last``
     - +1,500
     - +1,229
     - +1,279
   * - ``kyl_hard_loader``
     - ``kyl_job_table``
     - ``launch_ready``
     - +1,298
     - +720
     - +567
   * - ``kyl_hard_loader``
     - ``kyl_sched``
     - ``core_load_start``
     - +1,808
     - +1,737
     - +2,095
   * - ``kyl_hard_loader``
     - ``kyl_sense_buf``
     - ``sb_req``
     - +1,753
     - +573
     - +876
   * - ``kyl_ingest``
     - ``kyl_recovery``
     - ``slot_done_valid``
     - +1,286
     - +793
     - +628
   * - ``kyl_ingest``
     - ``kyl_regs``
     - ``evt_read_error``
     - +1,261
     - +1,792
     - +1,604
   * - ``kyl_ingest``
     - ``kyl_sense_buf``
     - ``sb_req``
     - +1,756
     - +573
     - +879
   * - ``kyl_job_table``
     - ``kyl_cfg_mgr``
     - ``ref_inc_valid``
     - +831
     - +1,221
     - +602
   * - ``kyl_job_table``
     - ``kyl_cpl``
     - ``entry_valid``
     - +1,627
     - +1,217
     - +1,394
   * - ``kyl_job_table``
     - ``kyl_dma``
     - ``out_done_ready``
     - +567
     - +1,175
     - +292
   * - ``kyl_job_table``
     - ``kyl_hard_core``
     - ``hard_result_ready``
     - +354
     - +1,474
     - +378
   * - ``kyl_job_table``
     - ``kyl_hard_loader``
     - ``launch_valid``
     - +1,714
     - +1,384
     - +1,647
   * - ``kyl_job_table``
     - ``kyl_llr_gen``
     - ``llr_return_ready``
     - +607
     - +1,608
     - +764
   * - ``kyl_job_table``
     - ``kyl_profile_store``
     - ``retry_index``
     - +1,030
     - +784
     - +364
   * - ``kyl_job_table``
     - ``kyl_recovery``
     - ``read_done_ready``
     - +498
     - +1,254
     - +302
   * - ``kyl_job_table``
     - ``kyl_regs``
     - ``abort_refused``
     - +624
     - +1,697
     - +871
   * - ``kyl_job_table``
     - ``kyl_sched``
     - ``job_since``
     - +1,262
     - +169
     - −19
   * - ``kyl_job_table``
     - ``kyl_soft_core``
     - ``soft_result_ready``
     - +441
     - +1,425
     - +416
   * - ``kyl_llr_gen``
     - ``kyl_cfg_mgr``
     - ``llr_core_pending``
     - +1,671
     - +1,722
     - +1,943
   * - ``kyl_llr_gen``
     - ``kyl_job_table``
     - ``soft_launch_ready``
     - +1,079
     - +962
     - +591
   * - ``kyl_llr_gen``
     - ``kyl_sched``
     - ``llr_pending``
     - +1,671
     - +137
     - +359
   * - ``kyl_llr_gen``
     - ``kyl_sense_buf``
     - ``sb_req_valid``
     - +1,240
     - +671
     - +460
   * - ``kyl_llr_gen``
     - ``kyl_soft_core``
     - ``soft_cancel_ctx``
     - +1,777
     - +901
     - +1,228
   * - ``kyl_out_arb``
     - ``kyl_hard_core``
     - ``core_out_ready``
     - +646
     - +1,128
     - +324
   * - ``kyl_out_arb``
     - ``kyl_post_check``
     - ``stream_hdr``
     - +1,684
     - +618
     - +853
   * - ``kyl_out_arb``
     - ``kyl_soft_core``
     - ``core_out_ready``
     - +646
     - +1,021
     - +218
   * - ``kyl_post_check``
     - ``kyl_dma``
     - ``wr_beats``
     - +1,780
     - +831
     - +1,162
   * - ``kyl_post_check``
     - ``kyl_out_arb``
     - ``stream_ready``
     - +1,125
     - +989
     - +665
   * - ``kyl_post_check``
     - ``kyl_sense_buf``
     - ``sb_req_valid``
     - +1,571
     - +671
     - +792
   * - ``kyl_profile_store``
     - ``kyl_cfg_mgr``
     - ``prof_hdr``
     - +1,527
     - +1,248
     - +1,325
   * - ``kyl_profile_store``
     - ``kyl_hard_core``
     - ``fill_req_ready``
     - +732
     - +1,103
     - +385
   * - ``kyl_profile_store``
     - ``kyl_hard_loader``
     - ``prof_hdr``
     - +1,527
     - +1,211
     - +1,288
   * - ``kyl_profile_store``
     - ``kyl_job_table``
     - ``retry_length``
     - +992
     - +761
     - +303
   * - ``kyl_profile_store``
     - ``kyl_llr_gen``
     - ``prof_hdr``
     - +1,527
     - +1,261
     - +1,338
   * - ``kyl_profile_store``
     - ``kyl_post_check``
     - ``prof_hdr``
     - +1,527
     - +687
     - +764
   * - ``kyl_profile_store``
     - ``kyl_soft_core``
     - ``fill_req_ready``
     - +732
     - +1,033
     - +316
   * - ``kyl_recovery``
     - ``kyl_ingest``
     - ``arm``
     - +1,229
     - +1,373
     - +1,152
   * - ``kyl_recovery``
     - ``kyl_job_table``
     - ``read_req_ready``
     - +976
     - +831
     - +357
   * - ``kyl_recovery``
     - ``kyl_regs``
     - ``evt_sense_req``
     - +1,297
     - +1,791
     - +1,638
   * - ``kyl_regs``
     - ``kyl_cfg_mgr``
     - ``tbl_req``
     - +1,727
     - +1,084
     - +1,360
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
     - +352
     - +690
   * - ``kyl_regs``
     - ``kyl_recovery``
     - ``slot_quota``
     - +1,749
     - +650
     - +948
   * - ``kyl_sched``
     - ``kyl_cfg_mgr``
     - ``dispatch_pending``
     - +1,710
     - +1,724
     - +1,985
   * - ``kyl_sched``
     - ``kyl_job_table``
     - ``soft_dispatch_job``
     - +22
     - +218
     - +340
   * - ``kyl_sched``
     - ``kyl_llr_gen``
     - ``cancel_req_ctx``
     - +1,787
     - +608
     - +945
   * - ``kyl_sched``
     - ``kyl_soft_core``
     - ``yield_ctx``
     - +1,720
     - +908
     - +1,177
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
     - +1,261
     - +407
   * - ``kyl_sense_buf``
     - ``kyl_llr_gen``
     - ``sb_req_ready``
     - +596
     - +1,299
     - +445
   * - ``kyl_sense_buf``
     - ``kyl_post_check``
     - ``sb_req_ready``
     - +596
     - +1,076
     - +221
   * - ``kyl_soft_core``
     - ``kyl_cfg_mgr``
     - ``soft_idle``
     - +944
     - +1,722
     - +1,217
   * - ``kyl_soft_core``
     - ``kyl_job_table``
     - ``soft_result_valid``
     - +1,720
     - +421
     - +692
   * - ``kyl_soft_core``
     - ``kyl_llr_gen``
     - ``soft_load_ready``
     - +966
     - +819
     - +335
   * - ``kyl_soft_core``
     - ``kyl_out_arb``
     - ``core_out_valid``
     - +1,620
     - +646
     - +817
   * - ``kyl_soft_core``
     - ``kyl_profile_store``
     - ``fill_req``
     - +1,654
     - +732
     - +936
   * - ``kyl_soft_core``
     - ``kyl_sched``
     - ``ctx_state``
     - +1,599
     - +9
     - +158

Known limits
------------

``kyl_top`` has not been assembled from its hardened units, so the wires of the top, its clock
tree and its OR gates are not laid out. A top with the cores as hardened blocks was not
attempted, for three reasons. Synthesis of ``kyl_top`` with the hard cores, the soft cores and the
LLR generator as black boxes (``SYNTH_BLACKBOXES="kyl_hard_core kyl_soft_core kyl_llr_gen" make
synth UNIT=kyl_top FILELIST=rtl/kyl_top.f``) gives 415,617 cells, 217,222 µm² and 62 macros
besides the nine boxes, twice the soft core, whose layout took 5.4 GB and 68 minutes on two cores here. Each
hard and soft core is also given its own ``CORE_ID``, which sets constants of its fill bus match
and of its result and output headers, so the top would need six hard-core and two soft-core
layouts rather than one of each. Finally, synthesis cannot keep ``kyl_job_table``,
``kyl_recovery`` or ``kyl_cpl`` as boxes, because they take type parameters.

The layouts of the hard and soft cores are made at their default ``CORE_ID`` (0 and 6). The other
instances differ only in those constants, and their layouts are not made.

The port delays and the boundary check assume that the top's clock tree reaches the reference
pin of every unit at the same time. The units' own trees have insertion delays of several hundred
picoseconds (403 to 692 ps in ``kyl_soft_core`` when its tree was built), which the top's tree would have to balance.

The time left between the scheduler and its neighbours is not met (see Results), so the block is
not yet shown to close at 400 MHz across its units.

The job table drives 8,864 input bits of the scheduler, and the output arbiter takes 5,131 input
bits. As separate layouts the job table and the arbiter are sized by their pins and end 8 % and
4 % full, and the top would have to route those buses between the units.
