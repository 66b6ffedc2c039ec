Synthesis
=========

The block is synthesized at one corner, the slowest, against the 3.0 ns clock
of ``syn/pxt_top.sdc``. Synthesis maps the RTL onto the ASAP7 standard cells
and keeps the RAM macros that ``pxt_ram_sp`` and ``pxt_ram_1r1w`` instantiate
as they are, so the netlist shows exactly which macros the design uses. Each
unit top is also synthesized on its own, which lets you judge a unit while
other units are still being written.

Running synthesis
-----------------

Run the targets from the repository root:

.. code-block:: text

    make synth                  every top, then a table of all summaries
    make synth-pxt_detector     one top
    make equiv                  equivalence of every unit netlist and its RTL
    make equiv-pxt_regs         the same for one top

The tops are ``pxt_top`` and the unit tops ``pxt_ingest``,
``pxt_frame_store``, ``pxt_detector``, ``pxt_track``, ``pxt_assign``,
``pxt_result``, ``pxt_regs``, ``pxt_matcher``, ``pxt_fitter``, ``pxt_perm``
and ``pxt_cal_fetch``, each with its own submodules. ``pxt_top``
reads every file of ``rtl/pxt.f``. A unit reads the files of ``rtl/pxt.f``
that lie in ``rtl/common`` and in its own folder, and also any ``.sv`` file
of its folder that the list does not name yet. The summary names such files
under ``unlisted``, because ``pxt_top`` will not build until they are added
to the list.

Every result goes to ``build/syn/<top>/``, and ``make synth`` writes the
table to ``build/syn/summary.txt``. These targets are not part of ``make lint
test elab``. A run of all tops took about 25 minutes with three tops at a
time on a loaded eight-core machine, most of it for ``pxt_top``.
``make synth-pxt_top SYN_THREADS=4`` alone took 26 minutes on the loaded
machine and held 3.9 GB. You can
set ``SYN_DIR`` (output folder), ``SYN_THREADS`` (threads for each top, default
8) and ``SYN_FLIST`` (file list) on the command line. ``make synth`` fails if a
top did not build, after it has printed the table.

Libraries and corner
--------------------

The standard cells are the RVT cells of the ASAP7 7.5-track library at the
slow corner (SS), in the five NLDM libraries AO, INVBUF, OA, SEQ and SIMPLE.
The macro libraries of every ``fakeram7`` and ``fakeregfile`` macro that the
RAM wrappers can pick are read after them. The PDK characterizes these macros
at a single corner, so their timing is the same at every corner. The
technology LEF, the RVT cell LEF and the macro LEFs are read for the wire
estimate. All files come from the ASAP7 platform of the layout flow, found
through ``FLOW_HOME``, and none is copied into the repository.

As in the platform's layout setup, the weakest cells (``*x1p*`` and ``*xp*``)
are not used because they congest routing. Scan flip-flops (``SDF*``) and
clock-gating cells (``ICG*``) are not used either. Every register holds the
value of its RTL register, never its complement, so that the netlist can be
checked against the RTL. ``rst_n`` is named as the reset.

Every top is built with the same constraints. On a unit top they budget 30%
of the clock for the logic outside each port (900 ps), which assumes that
the neighbouring unit registers its outputs. The reset is no exception: at
a unit top ``rst_n`` is the synchronized reset that ``pxt_top`` wires to
every asynchronously reset register of the unit, so its release is timed
from the port with the same budget, as a recovery check at every
asynchronous reset pin. Only in ``pxt_top``, where ``rst_n`` feeds the reset
synchronizer alone, is the path from ``rst_n`` into the synchronizer left
untimed, because its release is asynchronous by design. Synthesis leaves
the reset nets unbuffered for layout.

Summary
-------

Each run writes ``summary.txt`` with the fields below. The netlist, path
reports, cell usage and ``removed_registers.txt`` lie beside it. The last
lists every register bit of the RTL that has no flip-flop, with the reason
(unread, constant, or equal to another bit), which is where you look when a
unit turns out smaller than expected.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``status``
     - ``met``, ``marginal``, ``missed`` or ``failed`` (see below)
   * - ``cells``, ``registers``
     - Cell and flip-flop counts, macros included in the cells
   * - ``area_um2``, ``macro_area_um2``
     - Area of all cells and of the macros alone, in square micrometres
   * - ``slack_ps``
     - Worst setup slack with an ideal clock and wires estimated from fan-out
   * - ``start``, ``end``
     - Start and end point of that path
   * - ``path_cells``
     - Number of cells on that path, with the most frequent cell types
   * - ``estimate_ps``, ``estimate_path``
     - Worst setup slack by the layout estimate, which adds the clock tree,
       placed wires and port buffers, and its path
   * - ``recovery_ps``
     - Worst recovery slack at the asynchronous reset pins, with an ideal
       clock and the reset net unbuffered (``recovery.txt`` has the path)
   * - ``macros``
     - Macro types and counts
   * - ``clock``
     - Whether the clock is loose, with the time to spare, or out of reach
   * - ``warnings``
     - Number of synthesis warnings, listed in ``synth.log``

Synthesis trades spare time for area until the layout estimate is just met,
so a small positive ``estimate_ps`` is normal and does not mean that a unit is
close to failing. Read the ``clock`` line for the margin. The two slacks
disagree mostly on nets of high fan-out, which the ideal-clock timing leaves
unbuffered and the estimate counts as buffered by layout. A top is

* ``met`` when both slacks are positive,
* ``marginal`` when the estimate is met but the ideal-clock slack is
  negative, which usually points at a long carry chain or a wide operator
  fed by a net of high fan-out,
* ``missed`` when the estimate itself is negative, and
* ``failed`` when it did not elaborate.

The ideal-clock slack of ``pxt_top`` moves by up to a few hundred
picoseconds with changes elsewhere in the design, because synthesis spreads
its area recovery over all paths, and the worst path often moves to another
unit when one is shortened. Judge a top by the estimate and the ``clock``
line. A marginal path that stays the worst over several runs is worth
shortening in the RTL.

When one path misses the clock by more than 15%, synthesis relaxes its aim
for the whole clock and every other path gets slower too. Mend that path
first, then read the rest of the report again.

Equivalence
-----------

``make equiv`` checks every unit top in turn. For each one it synthesizes
the unit again with its inner stages kept, writes a word-level reference of
the same sources, and proves the netlist equal to it. The clock is ``clk``
and registers may be merged or duplicated. Unknown values of the reference
count as don't-care only when the reference reports such values. Only a
proof counts as a pass. A run out of time or without an answer fails,
because a real fault can end that way. ``make equiv`` tries every unit and
then fails if any of them was not proved. ``make equiv-<top>`` checks one
top, ``pxt_top`` included, and results go to ``build/syn/equiv/<top>/``.

Results
-------

Every top was synthesized on the final RTL of this release with the timed
reset release. The spare time is read from the ``clock`` line, and area
includes the macros. The worst ideal-clock path of ``pxt_top`` runs inside
the fitter's solver, from a partial product to the product register of one
of its multiply units (75 cells, 32 of them full adders), and that of
``pxt_fitter`` inside a neighbour lane, as :doc:`known_issues` describes.
The recovery column is the slack of the reset release at the asynchronous
reset pins, with the reset net unbuffered, which layout then buffers.

.. list-table:: Slow corner (SS, RVT), 3.0 ns clock
   :header-rows: 1
   :widths: 14 8 8 7 7 7 7 8 20 14

   * - Top
     - Cells
     - Area (um²)
     - Slack (ps)
     - Estimate (ps)
     - Recovery (ps)
     - Spare (ps)
     - Status
     - Macros
     - Measured by
   * - ``pxt_top``
     - 1,128,727
     - 310,924
     - -323
     - 2
     - 2,558
     - 919
     - marginal
     - 32 ``fakeram7_2048x39``, 6 ``fakeram7_256x256``, 55 ``fakeregfile_128x64``, 43 ``fakeregfile_32x46``, 26 ``fakeregfile_64x64``
     - ``make synth-pxt_top``
   * - ``pxt_ingest``
     - 4,831
     - 762
     - 84
     - 193
     - 1,938
     - 846
     - met
     - none
     - ``make synth-pxt_ingest``
   * - ``pxt_frame_store``
     - 18,646
     - 109,922
     - 176
     - 16
     - 2,016
     - 695
     - met
     - 32 ``fakeram7_2048x39``
     - ``make synth-pxt_frame_store``
   * - ``pxt_detector``
     - 44,479
     - 16,980
     - 152
     - 26
     - 1,938
     - 1,529
     - met
     - 37 ``fakeregfile_128x64``
     - ``make synth-pxt_detector``
   * - ``pxt_track``
     - 248,024
     - 36,467
     - 53
     - 235
     - 1,858
     - 1,866
     - met
     - none
     - ``make synth-pxt_track``
   * - ``pxt_assign``
     - 134,136
     - 21,387
     - 338
     - 160
     - 1,861
     - 1,485
     - met
     - 18 ``fakeregfile_64x64``
     - ``make synth-pxt_assign``
   * - ``pxt_result``
     - 10,559
     - 2,665
     - 101
     - 6
     - 1,861
     - 688
     - met
     - 4 ``fakeregfile_128x64``
     - ``make synth-pxt_result``
   * - ``pxt_regs``
     - 13,058
     - 2,199
     - 585
     - 315
     - 1,858
     - 912
     - met
     - none
     - ``make synth-pxt_regs``
   * - ``pxt_matcher``
     - 183,296
     - 28,526
     - -114
     - 16
     - 1,938
     - 1,191
     - marginal
     - 8 ``fakeregfile_64x64``
     - ``make synth-pxt_matcher``
   * - ``pxt_fitter``
     - 379,936
     - 76,488
     - -264
     - 2
     - 1,840
     - -
     - marginal
     - 6 ``fakeram7_256x256``, 9 ``fakeregfile_128x64``, 43 ``fakeregfile_32x46``
     - ``make synth-pxt_fitter``
   * - ``pxt_perm``
     - 68,667
     - 9,856
     - 76
     - 5
     - 1,861
     - 1,375
     - met
     - none
     - ``make synth-pxt_perm``
   * - ``pxt_cal_fetch``
     - 14,922
     - 3,360
     - 268
     - 287
     - 1,861
     - 1,362
     - met
     - 4 ``fakeregfile_128x64``
     - ``make synth-pxt_cal_fetch``
   * - ``pxt_state``
     - 34,185
     - 5,408
     - 97
     - 244
     - 1,935
     - 1,549
     - met
     - 1 ``fakeregfile_128x64``
     - ``make synth-pxt_state``

The routed netlist of a unit is checked against its RTL, which is the
stronger check, because the router only adds buffers, resizes cells and
builds the clock tree on the synthesized netlist. Every unit was laid out
again on this release, and every routed netlist was checked against the
final RTL (``make equiv-routed-<unit>``, one to six minutes each on an idle
machine). The routed netlist is flat, so each unit is checked on a layout
of its own, against a reference written from the sources that its
synthesis read. The routed ``pxt_track``, ``pxt_fitter`` and ``pxt_perm``
were checked with the stages of ``make equiv-<unit>`` as hints, which are
used only when that run wrote, byte for byte, the netlist that was laid out
(``make equiv-routed-<unit> EQ_ROUTED_HINTS=1``). Without hints the check
of the routed ``pxt_perm`` ran out of its 1,800 s with six compare points
undecided. Where the reference holds constant unknown
values, which its findings list, they were taken as don't-care.

.. list-table:: Equivalence of netlists and RTL
   :header-rows: 1
   :widths: 18 30 22 30

   * - Top
     - Synthesized netlist
     - Routed netlist
     - Measured by
   * - ``pxt_ingest``
     - not run (routed netlist checked)
     - equivalent
     - ``make equiv-pxt_ingest``, ``make equiv-routed-pxt_ingest``
   * - ``pxt_frame_store``
     - not run (routed netlist checked)
     - equivalent
     - ``make equiv-pxt_frame_store``, ``make equiv-routed-pxt_frame_store``
   * - ``pxt_detector``
     - not run (routed netlist checked)
     - equivalent
     - ``make equiv-pxt_detector``, ``make equiv-routed-pxt_detector``
   * - ``pxt_track``
     - equivalent
     - equivalent (with hints)
     - ``make equiv-pxt_track``, ``make equiv-routed-pxt_track EQ_ROUTED_HINTS=1``
   * - ``pxt_assign``
     - not run (routed netlist checked)
     - equivalent
     - ``make equiv-pxt_assign``, ``make equiv-routed-pxt_assign``
   * - ``pxt_result``
     - not run (routed netlist checked)
     - equivalent
     - ``make equiv-pxt_result``, ``make equiv-routed-pxt_result``
   * - ``pxt_regs``
     - not run (routed netlist checked)
     - equivalent
     - ``make equiv-pxt_regs``, ``make equiv-routed-pxt_regs``
   * - ``pxt_matcher``
     - not run (routed netlist checked)
     - equivalent
     - ``make equiv-pxt_matcher``, ``make equiv-routed-pxt_matcher``
   * - ``pxt_fitter``
     - equivalent
     - equivalent (with hints)
     - ``make equiv-pxt_fitter``, ``make equiv-routed-pxt_fitter EQ_ROUTED_HINTS=1``
   * - ``pxt_perm``
     - equivalent
     - equivalent (with hints)
     - ``make equiv-pxt_perm``, ``make equiv-routed-pxt_perm EQ_ROUTED_HINTS=1``
   * - ``pxt_cal_fetch``
     - not run (routed netlist checked)
     - equivalent
     - ``make equiv-pxt_cal_fetch``, ``make equiv-routed-pxt_cal_fetch``
   * - ``pxt_state``
     - not run (routed netlist checked)
     - equivalent
     - ``make equiv-pxt_state``, ``make equiv-routed-pxt_state``
   * - ``pxt_top``
     - not run
     - not proved (no answer within 3,600 s, see :doc:`known_issues`)
     - ``make equiv-routed-pxt_top``

Layout
------

The layout runs the stock OpenROAD flow on its ASAP7 platform, from
floorplan to GDS, on the synthesized netlist of a top. The flow's own
synthesis step is skipped, so the netlist that you place and route is
exactly the one of ``make synth-<top>``. The settings are in
``syn/config.mk`` and the constraints in ``syn/layout.sdc``. The tools
folder (``tools/``) names the router that runs these steps.

Running the layout
~~~~~~~~~~~~~~~~~~

.. code-block:: text

    make pnr                     pxt_top, synthesized first
    make pnr-pxt_matcher         one unit, synthesized first
    make pnr-pxt_matcher PNR_SYNTH=0
                                 the same on the netlist already in build/syn/
    make equiv-routed-pxt_matcher
                                 the routed netlist of a unit against its RTL
    make gate-sim                the routed pxt_top in the simulator
    make gate-sim GATE_NETLIST=synth
                                 the synthesized pxt_top instead

Every run starts afresh in ``build/pnr/<top>/``, with the flow's log in
``flow.log`` and the wall time and peak memory of the whole run in
``time.log``. ``PNR_CORES`` sets the threads (default 2). At the end,
``syn/pnr_report.py`` reads the flow's reports and writes ``summary.txt``.
The target fails when setup misses at WC, hold misses at BC, the router
leaves a DRC fault, a signal net of two or more pins has no routed wire, or
an input or output lacks its delay or an endpoint is not timed. It also
fails when a report or one of its sections is missing or holds a line that
the script cannot read. The ports and endpoints without a constraint are
listed in ``6_constraints.rpt``, which is empty when every one is
constrained. Both counts were added after the layouts of the earlier
release, so the table below gives them only for the layouts of this one.

Set-up
~~~~~~

The whole design is laid out as one flat netlist with every unit in it.
Its RAM macros are those that the wrappers in ``rtl/common`` pick, and
the configuration reads the LEF and Liberty files of every ``fakeram7`` and
``fakeregfile`` macro of the platform that has a model in ``dv/macros``.
The macros have no layout in the kit, so the GDS holds them as empty cells.
Macros are placed with a halo of 2 um.

Setup is closed at the WC corner (SS, 0.63 V, 100 C) and hold at the BC
corner (FF, 0.77 V, 25 C). The macro libraries have one corner only and are
read at both. The core is sized for 45% utilization with a placement
density of 0.60, and hold is repaired to a margin of 20 ps.

``syn/layout.sdc`` has the clock and port budget of ``syn/pxt_top.sdc``
(3.0 ns, 900 ps outside each port, 50 ps minimum delay on every input and
output), with three differences:

* Setup keeps 100 ps of clock uncertainty, but hold takes 20 ps. Once the
  clock tree is built, its skew is timed, and 100 ps of hold margin would
  only add delay cells.
* Inputs are driven by a ``BUFx2`` and outputs load 2 fF.
* The asynchronous reset pins of the registers are not timed until
  placement has buffered the reset nets. ``syn/restore_reset_timing.tcl``
  lifts that exception before clock tree synthesis, so recovery at WC and
  removal at BC are timed from then on, through repair and routing, and in
  every report of the routed design. At a unit top they are timed from the
  port ``rst_n``, with its input delays. At ``pxt_top`` they are timed from
  the second register of the reset synchronizer, and only the path from
  ``rst_n`` into the synchronizer's two clear pins stays untimed. The
  constraints and the hook take those pins as the synchronizer's
  asynchronous pins that ``rst_n`` reaches, because each mapped register
  also has a set pin, tied off. They stop the run unless ``rst_n`` reaches
  those two pins and nothing else.

Before global routing, ``syn/macro_edge_blockage.tcl`` extends the M4
obstruction of the register-file macros to their outline, as described in
`Routing at the register-file macros`_ below. It changes only the
abstract that the router sees, and it leaves the macros of the other
kinds, whose obstructions already reach their outline, as they are.

``syn/corner_report.tcl`` runs after the flow's final report. It writes the
die and core size, the cell and macro counts, the unrouted nets, the
unconstrained ports and endpoints, setup slack at WC and hold slack at BC,
and the recovery slack at WC and removal slack at BC of the asynchronous
reset pins to ``6_corners.rpt``, with the worst path of each beside it.
Setup and hold include these two checks, and the target also fails when
either of them misses.

Results
~~~~~~~

Every unit is also laid out on its own with the same configuration and
constraints, each as a flat block of its own size, as the whole design is
past 40,000 cells. Every unit was laid out on the final RTL of this release.
Every figure below is measured after detailed routing with extracted
parasitics, setup and recovery at WC, hold and removal at BC. The recovery
and removal paths of every unit run from the port ``rst_n`` through the
reset buffers that repair inserts. The worst setup path of ``pxt_fitter``
runs from the window-row input (``match_fit_beat``, with the 900 ps
budgeted outside the port), and that of ``pxt_frame_store`` from its read
request input (``det_store_req``).

.. list-table:: Unit layouts
   :header-rows: 1
   :widths: 13 8 6 11 8 8 8 8 5 7 18

   * - Top
     - Cells
     - Macros
     - Die (um)
     - Setup WNS (ps)
     - Hold WNS (ps)
     - Recovery WNS (ps)
     - Removal WNS (ps)
     - DRC
     - Unrouted nets
     - Measured by
   * - ``pxt_ingest``
     - 6,937
     - 0
     - 45.1 x 45.1
     - +721.2
     - +18.8
     - +1,682.0
     - +46.8
     - 0
     - 0
     - ``make pnr-pxt_ingest``
   * - ``pxt_cal_fetch``
     - 18,709
     - 4
     - 90.7 x 90.7
     - +854.9
     - +20.9
     - +1,380.5
     - +51.6
     - 0
     - 0
     - ``make pnr-pxt_cal_fetch``
   * - ``pxt_frame_store``
     - 27,245
     - 32
     - 500.6 x 500.6
     - +53.8
     - +9.0
     - +443.9
     - +160.6
     - 0
     - 0
     - ``make pnr-pxt_frame_store``
   * - ``pxt_detector``
     - 64,497
     - 37
     - 199.4 x 199.4
     - +748.5
     - +14.4
     - +1,280.3
     - +53.8
     - 0
     - 0
     - ``make pnr-pxt_detector``
   * - ``pxt_matcher``
     - 239,046
     - 8
     - 255.9 x 255.9
     - +590.3
     - +16.7
     - +1,071.5
     - +122.6
     - 0
     - 0
     - ``make pnr-pxt_matcher``
   * - ``pxt_fitter``
     - 446,351
     - 58
     - 419.4 x 419.4
     - +113.9
     - +9.4
     - +359.1
     - +188.2
     - 0
     - 0
     - ``make pnr-pxt_fitter PNR_CORES=3``
   * - ``pxt_state``
     - 48,270
     - 1
     - 113.7 x 113.7
     - +861.6
     - +17.3
     - +927.1
     - +82.6
     - 0
     - 0
     - ``make pnr-pxt_state``
   * - ``pxt_track``
     - 323,884
     - 0
     - 288.7 x 288.7
     - +462.0
     - +18.6
     - +695.7
     - +64.7
     - 0
     - 0
     - ``make pnr-pxt_track PNR_CORES=3``
   * - ``pxt_assign``
     - 162,168
     - 18
     - 222.4 x 222.4
     - +804.3
     - +17.5
     - +943.8
     - +105.4
     - 0
     - 0
     - ``make pnr-pxt_assign``
   * - ``pxt_perm``
     - 77,869
     - 0
     - 152.0 x 152.0
     - +1,116.3
     - +18.5
     - +1,313.6
     - +93.0
     - 0
     - 0
     - ``make pnr-pxt_perm``
   * - ``pxt_result``
     - 17,298
     - 4
     - 81.3 x 81.3
     - +517.2
     - +20.9
     - +1,349.6
     - +58.2
     - 0
     - 0
     - ``make pnr-pxt_result``
   * - ``pxt_regs``
     - 17,918
     - 0
     - 73.9 x 73.9
     - +625.6
     - +22.2
     - +1,462.3
     - +47.1
     - 0
     - 0
     - ``make pnr-pxt_regs``

.. list-table:: Utilization, power and run time of the unit layouts
   :header-rows: 1
   :widths: 22 10 16 12 12 28

   * - Top
     - Util.
     - Power WC (mW)
     - Wall time
     - Peak memory
     - Measured by
   * - ``pxt_ingest``
     - 57%
     - 0.57
     - 0:32
     - 0.4 GB
     - ``make pnr-pxt_ingest``
   * - ``pxt_cal_fetch``
     - 50%
     - 9.61
     - 0:45
     - 0.5 GB
     - ``make pnr-pxt_cal_fetch``
   * - ``pxt_frame_store``
     - 46%
     - 36.1
     - 6:52
     - 1.5 GB
     - ``make pnr-pxt_frame_store``
   * - ``pxt_detector``
     - 50%
     - 79.1
     - 3:13
     - 1.2 GB
     - ``make pnr-pxt_detector``
   * - ``pxt_matcher``
     - 53%
     - 37.2
     - 5:18
     - 3.2 GB
     - ``make pnr-pxt_matcher``
   * - ``pxt_fitter``
     - 49%
     - 139
     - 9:08
     - 5.7 GB
     - ``make pnr-pxt_fitter PNR_CORES=3``
   * - ``pxt_state``
     - 57%
     - 7.69
     - 1:30
     - 0.8 GB
     - ``make pnr-pxt_state``
   * - ``pxt_track``
     - 53%
     - 24.5
     - 6:34
     - 4.5 GB
     - ``make pnr-pxt_track PNR_CORES=3``
   * - ``pxt_assign``
     - 51%
     - 42.5
     - 10:22
     - 2.4 GB
     - ``make pnr-pxt_assign``
   * - ``pxt_perm``
     - 49%
     - 9.54
     - 3:25
     - 1.3 GB
     - ``make pnr-pxt_perm``
   * - ``pxt_result``
     - 56%
     - 9.56
     - 0:54
     - 0.5 GB
     - ``make pnr-pxt_result``
   * - ``pxt_regs``
     - 53%
     - 1.9
     - 1:13
     - 0.5 GB
     - ``make pnr-pxt_regs``

Power is that of the flow's final report, with its default switching
activity. Wall time and peak memory are those of the flow in the make call
(``PNR_SYNTH=0``, on the netlists of ``make synth-<unit>``), with the
``PNR_CORES`` that the ``Measured by`` column names (2 by default), on an
eight-core machine that ran two layouts and up to eight simulations at a
time. Each routed netlist was the same, byte for byte, as that of an
earlier run of the same netlists and settings before the constraints
gained their check of the synchronizer match, which changes nothing at a
unit top, so the equivalence checks above hold for it. The later choice of
the synchronizer's pins by the fanout of ``rst_n`` changes nothing there
either. ``make pnr-pxt_regs`` and ``make pnr-pxt_ingest`` wrote the same
routed netlists, byte for byte, with the constraints and hook before it
and after it.

Routing at the register-file macros
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the change described here, the fitter did not close its routing. Two
runs on an earlier fitter RTL left 289 router faults at 45% utilization and
340 at 35% utilization with a placement density of 0.50, all on M4 (``make
pnr-pxt_fitter`` with the utilization and density of ``syn/config.mk``
changed). A third run, on the fitter RTL before its neighbour lanes and at the
usual 45%, left 861 faults after four rounds of the router and stopped at
extraction (``make pnr-pxt_fitter PNR_SYNTH=0``, 258,068 cells in synthesis).
Lower density did not help, because the faults do not come from congestion.

The router's report of that third run puts every fault at the pin edge of
a register-file macro (``fakeregfile_128x64``), at five of its six
instances, and none at the six ``fakeram7_256x256`` macros of the window
rows. Of the 861 faults, 502 lie between a pin connection and a VDD or VSS
rail of the macro itself on M4 (shorts, metal and corner spacing,
end-of-line rules), 271 between a pin connection and the macro's M4
obstruction, and 88 between the connections of neighbouring pins on M5
and M6 and their vias.

The cause is the abstract of the register-file macros. Their signal pins
lie on M4 along one edge, from 0 to 0.024 um inside it, at a pitch of 0.144
um. Their M4 power rails, 0.096 um wide, run across the macro from 0.048 um
inside that edge, 24 nm from the pins. The M4 obstruction starts only 0.1
um inside the edge, so the router takes the strip between the pins and the
obstruction as free. Where the load of a pin lies above or below the macro,
the router leaves the pin by a via to M5 placed on the pin. The M4
enclosure of that via and the patch that gives the pin's M4 its minimum
area then reach into the strip, onto the rail ends or within their spacing,
and the M5 ends of such vias crowd each other along the pin column. Neither
the halo nor the channel width is the cause, because an edge that faced
open rows had 89 faults, while the others faced a neighbouring macro across
the 2 um halo. The power grid's own straps on M5 and M6 take no part,
because every power shape in the report is a rail of the macro. The
single-port RAM macros (``fakeram7_*``) obstruct M4 over their whole
outline, pins included, and none of their pins had a fault, so the RAM
wrapper's choice of the 256-bit macro for the 153-bit window rows was left
as it is.

``syn/macro_edge_blockage.tcl`` therefore adds M4 obstructions to the
register-file masters from the outline to their existing obstruction, on
both sides, before global routing. In general it extends every routing
obstruction of a macro that stops less than 1 um short of the outline.
The pins are then reached from outside the macro only.

Detailed routing alone (the flow's ``do-5_2_route`` step), run again on the
global route of the third fitter run, left the same 861 faults without the
change and none with it. The whole flow with the change then routed that
fitter with no fault and no unrouted net, setup met at WC by 222.2 ps and
hold at BC by 15.1 ps (311,978 cells, 12 macros, 356.5 um square, ``make
pnr-pxt_fitter PNR_SYNTH=0``). The detector, with 37 register-file macros,
left 4,408 faults after 21 rounds without the change, on its RTL before the
port struct grew (``make pnr-pxt_detector PNR_SYNTH=0
PRE_GLOBAL_ROUTE_TCL=``) and none with it. The matcher and the assignment
unit, with eight and 18 smaller register-file macros of the same abstract,
routed without a fault both before the change and with it.

Whole design
~~~~~~~~~~~~

``make pnr`` lays out ``pxt_top`` whole, as one flat netlist of
1,128,727 cells with its 162 macros, from the same configuration and
constraints as the units. On the final RTL it routed with no router DRC
fault and no unrouted net, and met setup, hold, recovery and removal with
every port constrained. The figures below are those of ``make pnr`` from a
clean checkout, with the default two threads. A second run of the same
netlist with ``make pnr-pxt_top PNR_SYNTH=0 PNR_CORES=8`` wrote the same
database after every step and the same routed netlist, byte for byte, in
12:36 with 14.7 GB at most.

.. list-table:: ``make pnr`` on ``pxt_top``
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Cells after routing, macros
     - 1,305,992, 162
   * - Die, utilization
     - 838.7 um square, 47%
   * - Setup at WC
     - +52.9 ps, from the input ``m_axi_bvalid`` (with the 900 ps
       budgeted outside the port) to the result writer's response count
   * - Hold at BC
     - +4.6 ps, into the write data of a frame-store RAM macro
   * - Recovery at WC, removal at BC
     - +1,000.1 ps and +76.3 ps, from the second register of the reset
       synchronizer
   * - Router DRC faults, unrouted nets, unconstrained ports and endpoints
     - 0, 0, 0
   * - Power at WC
     - 380 mW
   * - Wall time, peak memory
     - 35:21 for the whole make call, synthesis included (31:54 in the
       flow's steps), 14.5 GB at most

The flow's final report also lists two pins above the 320 ps slew limit
of the library, which the target does not check (see :doc:`known_issues`).

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gate-sim`` runs ``dv/top/test_top_gate.py`` on the netlist of
``pxt_top`` with the kit's RVT cell models, without their specify blocks,
from unknown values. Its four tests check that every control output of
the ports is 0 or 1 on each of the first 32 cycles after reset, run two
64x16 frames with three ions in linear mode and in 2D mode, and run three
such frames in rotating mode about the middle of the window, with every
record compared with the model. The rotating run also checks that every
record carries the rotating-mode status bits. The netlist has no name for
the fitter's ion stream, which the model takes its ions from, so the module
runs on the RTL first (row ``gate.rtl`` of ``dv/top/gate.list``) and its
ion frames are replayed on the netlist run. The row ``top.gate_random`` runs the same
module on the RTL from a random two-state start, in CI.

On the netlist, each test has a row of its own, run in this order:
``gate.top.reset``, ``gate.top.linear``, ``gate.top.2d`` and
``gate.top.rotate``. Each row is judged as soon as it ends, so the reset
check reports within minutes and does not wait for the long tests. Every
row reads the netlist again, which takes 1.5 to 4 minutes.
``GATE_ROWS`` picks the rows, and two calls can run side by side when each
has its own ``PXT_BUILD`` (the folder of the RTL run) and ``GATE_DIR``, for
example:

.. code-block:: text

    make gate-sim GATE_NETLIST=synth GATE_ROWS=gate.top.2d
    PXT_BUILD=$PWD/build/ga make gate-sim GATE_NETLIST=synth \
        GATE_DIR=build/gateA GATE_ROWS="gate.top.reset gate.top.linear"

Check ``free -g`` first. A row that the kernel stops for lack of memory
fails with the testcase ``simulator`` (exit -9), even when its test has
already passed.

Note that ``make -n gate-sim`` runs the simulations too, because the loop
over the netlist rows is marked recursive for make to show each verdict as
it comes.

The four rows were run on both netlists of this release: the synthesized
one (``make gate-sim GATE_NETLIST=synth``) from ``make synth-pxt_top`` in
the table above (1,128,727 cells), and the routed one of ``make pnr``
(``make gate-sim``). On the routed netlist the reset row took 50 s, the
linear row 2,169 s, the 2D row 1,885 s and the rotating row 2,395 s, one
call at a time on an eight-core machine that ran little else, with at most
18.2 GB of resident memory. Every test passed there, with every record and
event equal to the model's and the records on the same cycles as in the RTL
run. The rest of this section gives the runs on the synthesized netlist.

The tests run two width rounds on every ion and check that the records
carry motion estimates. Each row ran in a call of its own
(``GATE_ROWS``), one or two at a time on an eight-core machine. The reset
row took 41 s, the linear row 1,309 s, the 2D row 1,340 s and the rotating
row 1,849 s, and a call peaked at 15 to 17 GB of resident memory. The first
tries of the linear and 2D rows were stopped by the kernel for lack of
memory beside other jobs and were run again alone.

.. list-table:: Gate-level run of the synthesized ``pxt_top``
   :header-rows: 1
   :widths: 40 35 25

   * - Test
     - Result
     - Measured by
   * - Control outputs known after reset
     - passed, all 12 known on each of the 32 cycles
     - ``make gate-sim GATE_NETLIST=synth``, row ``gate.top.reset``
   * - Linear mode, two 64x16 frames with two width rounds
     - passed, both records and all five events equal to the model's, the
       records on the same cycles as in the RTL run (3,294 and 4,370), six
       entries with a motion estimate
     - ``make gate-sim GATE_NETLIST=synth``, row ``gate.top.linear``
   * - 2D mode, two 64x16 frames with two width rounds
     - passed, both records and all five events equal to the model's, the
       records on the same cycles as in the RTL run (3,294 and 4,370), six
       entries with a motion estimate
     - ``make gate-sim GATE_NETLIST=synth``, row ``gate.top.2d``
   * - Rotating mode, three 64x16 frames with two width rounds
     - passed, the three records and eight events equal to the model's, the
       records on the same cycles as in the RTL run (3,300, 4,645 and
       5,653), nine positions within 0.00187 pixel of the float64 fit
     - ``make gate-sim GATE_NETLIST=synth``, row ``gate.top.rotate``

The RTL run of the same module (row ``gate.rtl``) passed all four tests,
and ``m_axi_wlast`` is known from reset in both runs. Synthesis turns
register bits without reset that it finds constant into constants, taking
their power-up value to be that constant. On those bits the netlist started
from unknown values is more defined than the RTL, and the RTL run from
unknown values passes the reset check as well. The check covers the 12
one-bit control outputs, not data outputs such as ``prdata`` or
``m_axi_awaddr``.

Not run
~~~~~~~

The following was not run or did not finish, so no figure above covers it:

* Place and route of ``pxt_top`` past global placement, on any RTL, and
  with it the equivalence check of its routed netlist
  (``make equiv-routed``) and a gate-level run of a routed netlist.
* KLayout's DRC deck on the GDS (the flow's ``make drc``). The DRC count
  above is the router's own check.
* Power with the switching activity of a test. The power figures use the
  flow's default activity.
* ``make equiv`` as one call. On this release only the synthesized
  netlists that the routed checks took hints from were checked, by their
  own targets, which run the same steps. The routed netlist of every unit
  was checked.
