Kyllini-LDPC layout
===================

Kyllini-LDPC holds about 1.6 million cells and several hundred memory macros, far past the
40,000 cells that a flat layout run can take on the project's machines. It is therefore laid out
unit by unit. The layout units are the LLR generator ``kyl_llr_gen`` (46,000 cells after
synthesis), the hard core ``kyl_hard_core`` (142,000) and the soft core ``kyl_soft_core``
(208,000). The rest of ``kyl_top``, with the cores as hardened blocks, is not laid out (see Known
limits).

Flow
----

``make pnr UNIT=<unit>`` synthesizes the unit from ``rtl/<unit>.f`` with the project's own
synthesis (the same run as ``make synth``) and takes that netlist through the stock
OpenROAD-flow-scripts stages on the router: floorplan, macro placement, power grid, placement,
clock tree, global and detailed route, fill, extraction and the GDS merge. ``make pnr`` without
``UNIT`` lays out every unit in turn and fails if any one fails. Each run starts from an empty
``build/pnr/<unit>``. The synthesis step fails the run when its own timing estimate is negative.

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
     - timing at each corner, area, cell usage and antenna check after the final extraction,
       into ``6_figures.rpt``
   * - ``syn/pnr/check_reports.py``
     - reads the figures and the router's DRC report, writes ``build/pnr/<unit>/summary.txt`` and
       checks the targets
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
later stage reads it from there. There are no timing exceptions.

Figures and targets
-------------------

``check_reports.py`` fails when ``6_figures.rpt``, the router's DRC report, or the final netlist,
DEF or GDS is missing, or when a section of the figures lacks a path or a count that it should
hold. It then fails on any negative setup or hold slack at either corner, on any DRC violation,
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

Each unit was laid out with ``make pnr UNIT=<unit>`` on three cores (``PNR_CORES=3``), from the
RTL of commit ``fec6460``. Slacks are in ps after the final extraction. Cells exclude fill and tap
cells and macros, and include the buffers of the layout. Wall time and peak memory cover synthesis and
layout together.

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
   * - ``kyl_llr_gen``
     - +576, 0
     - +1.8
     - +1282, +37.2
     - 66,002
     - 0
     - 8,443 µm², 32 %
     - 0, 0
     - 3 min 23 s, 1.2 GB
   * - ``kyl_hard_core``
     - +1017, 0
     - +5.7
     - +1240, +31.7
     - 187,473
     - 48
     - 37,772 µm², 45 %
     - 0, 0
     - 13 min 14 s, 3.3 GB
   * - ``kyl_soft_core``
     - +716, 0
     - +1.1
     - +1150, −5.9 (not met)
     - 348,844
     - 346
     - 135,775 µm², 45 %
     - 0, 0
     - 16 min 27 s, 5.4 GB

Every target is met in ``kyl_llr_gen`` and ``kyl_hard_core``. ``kyl_soft_core`` meets setup at
both corners, hold at BC and the DRC and antenna targets, and misses hold at WC on seven endpoints
(see Known limits), so ``make pnr UNIT=kyl_soft_core`` fails. Hold repair adds most of the layout's buffers (12,143 in
``kyl_llr_gen``, 23,465 in ``kyl_hard_core`` and 77,066 in ``kyl_soft_core``), because hold is checked with the same 50 ps of
clock uncertainty as setup, which is more than the clock-to-output delay and logic of short
register paths give at the fast corner.

Known limits
------------

The rest of ``kyl_top``, with the hard and soft cores as hardened blocks, has not been laid out.
Apart from its eight cores it holds about 449,000 cells and 62 memory macros (synthesis of the
whole block), three times what the flow was seen to take to GDS in five minutes, and it needs a
top netlist in which the cores are black boxes behind their layout abstracts, which the project's
synthesis does not yet write. Its place and route, and the timing between the cores and the rest
of the block, are therefore unchecked.

``kyl_soft_core`` misses hold at the slow corner by 5.9 ps on seven endpoints, the registers
``u_post.load_llr_q`` that take the input ``load_llr`` directly. Its clock tree has 310 ps of skew
(insertion 462 to 773 ps at WC), so these registers are clocked far later than the reference pin
of the port delays, and the final extraction took about 20 ps from the hold slack that repair had
left. A first run ended at −8.5 ps, and a second, with hold repair aiming 20 ps above zero
(``HOLD_SLACK_MARGIN``), at −5.9 ps. The path has no logic, so the fix lies in the layout, not in
the RTL.

The port delays assume that the neighbouring units share this unit's clock tree. At the top
level the cores' clock pins are reached through the top's own tree, whose insertion delay is not
part of these runs.
