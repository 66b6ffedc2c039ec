Verification
============

The block is verified against one transaction-level reference model, written
from this specification by verifiers who did not read the RTL. The model
(``dv/model/pxt_model.py``) is bit-exact for conversion, detection, tracking,
the assignment, records, events, counters and the register file. Its own
checks (``dv/model/test_model.py``) compare it with independent
implementations: SciPy filters for the detector, a brute-force search of
order-preserving matchings for the assignment, and direct formulas for the
conversion and the PSF integral. The synthetic frames
(``dv/model/frames.py``) are made with NumPy at fixed named seeds: Gaussian
PSF width 1.2 to 2.0 pixels, 500 to 5,000 photons per ion and Poisson
background of 2 to 20 photons per pixel.

Every test runs with the bound checker modules of ``dv/checkers`` compiled
in. They carry the handshake rules of every valid/ready interface, the AXI4
write, AXI4-Stream and APB protocol rules, FIFO overflow and underflow, and
the frame invariants: one record or one counted overflow per accepted frame
in frame order, no bank written while a reader holds it, a watermark that
never goes back, and a partial, order-preserving matching in every
assignment. A failed assertion fails the run.

Running the tests
-----------------

``make test`` runs every row of ``dv/units/tests.list`` and
``dv/top/tests.list`` in parallel, each in its own folder under
``build/tests``, and the model checks under pytest. It then reads every
``results.xml`` and prints one line per testcase and a closing
``N passed, N failed, N skipped`` line. A missing or unreadable results file,
a simulator error, a time-out or a test module that no row runs is a
failure. ``make test-ID`` runs one row. ``PXT_SEED`` changes the simulator
seed, which is 1 by default, and every test draws its stimulus from fixed
named seeds of its own. A failing test that is listed in
:doc:`known_issues` is counted as skipped and printed as ``XFAIL``.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Row
     - Covers
   * - ``common.*``
     - FIFO at several depths and on RAM storage, skid buffer, reset
       synchronizer, single-port and 1R1W RAM wrappers in every mapping
   * - ``ingest.ingest``
     - Every malformed cause alone and at random, the frame after each abort,
       frame numbers, conversion and saturation codes, back-to-back frames,
       no free bank, commit capture at the last line, at an abort and while
       idle, enable, reset in mid-frame
   * - ``ingest.bypass``
     - Candidate to unfitted ion conversion and the matcher-side bank release
   * - ``store``
     - Random aligned and unaligned reads against a model, read and write
       collisions, watermark waits, an abort while a matcher read waits
       followed by two frames, bank alternation and release order, reset in
       mid-frame
   * - ``detect.unit``
     - Candidate lists bit-exact with a model on Poisson frames, edge and
       saturated ions, close pairs, plateaus, box widths 3 and 15, the
       128-candidate overflow, aborts, small windows and the 512x64 cycle
       count
   * - ``track.table``
     - Predictor update, coasting and loss, gates, new tracks, clears on mode
       and ion-count changes, ion overflow, aborted frames, random record
       streams with backpressure, and the 32 by 32 latency
   * - ``assign.dp``
     - The dynamic program against a reference recurrence and a brute-force
       search, corner sizes 0 to 64, forbidden entries, and the cycle bound
   * - ``result``
     - Record addresses, ring wrap, ring full, write errors with slot reuse,
       AXI backpressure, a held result stream with merges and drops, reset in
       mid-burst
   * - ``regs``
     - Reset values, every register, refusals, interrupt, counters, commit
       capture including the same-cycle cases, APB in and after reset

Top-level tests
---------------

Top-level tests drive ``pxt_top`` with a camera model that honours
``tready`` and inserts random gaps, an AXI memory with random ready, random
response latency and error injection, an APB driver that takes every address
from ``include/pxt_regs.h`` and a result-stream sink with random and long
backpressure. Records are read from the memory as ``RING_HEAD`` advances and
compared word for word with the model. Windows are 64x16 to 128x32 with 2 to
8 ions, except in the throughput run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Row
     - Covers
   * - ``top.clean``
     - Linear chains of 4 and 8 ions over 32 frames, a 64-site record,
       saturated ions, crowded frames
   * - ``top.clean_random``
     - ``top.clean`` with every flop starting from a random value
   * - ``top.malformed``
     - Every malformed cause under backpressure, a random mix, frames while
       disabled, enable in mid-frame
   * - ``top.reset``
     - Reset in mid-frame, in mid-record and in mid-APB transfer, each
       followed by a pixel and an APB read in the first cycles after reset
   * - ``top.commit``
     - Commits of the ion count and of the window width while a frame is in
       flight
   * - ``top.ring``
     - Ring full then freed, write errors (SLVERR and DECERR) with slot reuse
   * - ``top.events``
     - Result stream held throughout and in long random holds
   * - ``top.tracking``
     - A dark ion that coasts while its neighbour stays, and one that is lost
   * - ``top.perf``
     - Record latency on 128x32 frames, and back-to-back 512x64 frames with
       ``tready`` high throughout
   * - ``top.regs``
     - Register access at the top level
   * - ``top.random``
     - Constrained-random regression over many frames with malformed frames,
       commits, and random backpressure on every port
   * - ``top.review``
     - One directed test per design-review case that the built units can show
       (see :doc:`design_review`)

Mutation testing
----------------

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults drawn
once over the unit RTL with ``shuf`` and a fixed random source, each with the
test that must catch it. ``dv/mutants/mutants.py run`` applies each fault to a
copy of the tree under ``build/mutants`` and runs its test there. A build
error or a wall-clock time-out never counts as a kill.

Not run yet
-----------

Line and branch coverage, the formal proofs and the gate-level runs are not
part of this tree yet, and :doc:`known_issues` lists them.
