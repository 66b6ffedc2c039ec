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
    make equiv                  equivalence of the pxt_ingest netlist and its RTL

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
time on a loaded eight-core machine, most of it for ``pxt_top``. You can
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
the neighbouring unit registers its outputs.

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
   * - ``macros``
     - Macro types and counts
   * - ``clock``
     - Whether the clock is loose, with the spare time of a build for speed,
       or out of reach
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

``make equiv`` synthesizes ``pxt_ingest`` again with its inner stages kept,
writes a word-level reference of the same sources, and proves the netlist
equal to it. The clock is ``clk`` and registers may be merged or duplicated.
Unknown values of the reference count as don't-care only when the reference
reports such values. Only a proof counts as a pass. A run out of time or
without an answer fails, because a real fault can end that way. You can run
the same check on any other top with ``make equiv-<top>``. Results go to
``build/syn/equiv/<top>/``.

Results
-------

The spare time is that of a build for speed, from the ``clock`` line. Area
includes the macros.

.. list-table:: Slow corner (SS, RVT), 3.0 ns clock
   :header-rows: 1
   :widths: 16 9 9 8 8 8 9 20 13

   * - Top
     - Cells
     - Area (um²)
     - Slack (ps)
     - Estimate (ps)
     - Spare (ps)
     - Status
     - Macros
     - Measured by
   * - ``pxt_top``
     - 855,925
     - 267,235
     - -246
     - 29
     - 952
     - marginal
     - 32 ``fakeram7_2048x39``, 6 ``fakeram7_256x256``, 50 ``fakeregfile_128x64``, 26 ``fakeregfile_64x64``
     - ``make synth-pxt_top``
   * - ``pxt_ingest``
     - 4,714
     - 729
     - 161
     - 255
     - 777
     - met
     - none
     - ``make synth-pxt_ingest``
   * - ``pxt_frame_store``
     - 14,014
     - 109,300
     - 164
     - 11
     - 685
     - met
     - 32 ``fakeram7_2048x39``
     - ``make synth-pxt_frame_store``
   * - ``pxt_detector``
     - 43,590
     - 16,825
     - 154
     - 1
     - 1,530
     - met
     - 37 ``fakeregfile_128x64``
     - ``make synth-pxt_detector``
   * - ``pxt_track``
     - 131,912
     - 19,527
     - 234
     - 280
     - 1,880
     - met
     - none
     - ``make synth-pxt_track``
   * - ``pxt_assign``
     - 134,136
     - 21,387
     - 338
     - 160
     - 1,485
     - met
     - 18 ``fakeregfile_64x64``
     - ``make synth-pxt_assign``
   * - ``pxt_result``
     - 7,939
     - 2,027
     - 139
     - 84
     - 845
     - met
     - 3 ``fakeregfile_128x64``
     - ``make synth-pxt_result``
   * - ``pxt_regs``
     - 9,016
     - 1,530
     - 478
     - 185
     - 915
     - met
     - none
     - ``make synth-pxt_regs``
   * - ``pxt_matcher``
     - 182,225
     - 28,437
     - 112
     - 19
     - 1,191
     - met
     - 8 ``fakeregfile_64x64``
     - ``make synth-pxt_matcher``
   * - ``pxt_fitter``
     - 255,006
     - 55,176
     - -228
     - 16
     - 1,261
     - marginal
     - 6 ``fakeram7_256x256``, 6 ``fakeregfile_128x64``
     - ``make synth-pxt_fitter``
   * - ``pxt_perm``
     - 68,358
     - 9,831
     - 217
     - 145
     - 1,375
     - met
     - none
     - ``make synth-pxt_perm``
   * - ``pxt_cal_fetch``
     - 14,900
     - 3,356
     - 208
     - 253
     - 1,363
     - met
     - 4 ``fakeregfile_128x64``
     - ``make synth-pxt_cal_fetch``

Every check below passed with a proof. Where the reference holds constant
unknown values, which its findings list, they were taken as don't-care.

.. list-table:: Equivalence of netlist and RTL
   :header-rows: 1
   :widths: 24 20 28 28

   * - Top
     - Result
     - Unknown values
     - Measured by
   * - ``pxt_ingest``
     - equivalent
     - none
     - ``make equiv``
   * - ``pxt_frame_store``
     - equivalent
     - none
     - ``make equiv-pxt_frame_store``
   * - ``pxt_assign``
     - equivalent
     - don't-care
     - ``make equiv-pxt_assign``
   * - ``pxt_result``
     - equivalent
     - don't-care
     - ``make equiv-pxt_result``
   * - ``pxt_regs``
     - equivalent
     - don't-care
     - ``make equiv-pxt_regs``
