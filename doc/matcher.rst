Template matcher
================

The template matcher (``pxt_matcher``) scores every candidate of a frame
against each loaded species template by masked normalized cross-correlation
(NCC) over a search of plus or minus 3 pixels, picks the best placement and
species, and sends each accepted ion to the fitter as a fit window. It reads
the 15 x 15 pixel neighbourhood of a candidate from the frame store, and it
owns the template table that software loads through the registers.

The search runs on a MAC array of 7 horizontal offsets by 9 template taps.
Each cycle takes one template row of one species against one image row and
adds 7 partial sums, one per horizontal offset. Side adder lanes form the
masked sums that normalization needs in the same cycles, so the cost of a
candidate does not depend on how many of its pixels are valid.

Ports
-----

All ports are in the ``clk`` domain and the types come from ``pxt_pkg``.
``rst_n`` is the active-low asynchronous reset.

.. list-table::
   :header-rows: 1
   :widths: 32 8 22 38

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``det_match_valid``, ``det_match_ready``
     - in, out
     - ``logic``
     - Candidate stream handshake (see :doc:`detector`, Candidate stream)
   * - ``det_match_beat``
     - in
     - ``pxt_cand_beat_t``
     - SOF, candidate or EOF beat
   * - ``match_store_req_valid``, ``match_store_req_ready``
     - out, in
     - ``logic``
     - Segment read handshake
   * - ``match_store_req``
     - out
     - ``pxt_seg_req_t``
     - Bank, row and even x of a 32-pixel segment
   * - ``store_match_resp_valid``
     - in
     - ``logic``
     - Response present, four cycles after the request was accepted
   * - ``store_match_resp``
     - in
     - ``pxt_seg_resp_t``
     - Pixels, lane valid bits and aborted flag
   * - ``match_store_release``, ``match_store_release_bank``
     - out
     - ``logic``, ``logic [BankW-1:0]``
     - One-cycle pulse when the matcher is done with a bank
   * - ``store_match_bank_state``
     - in
     - ``pxt_bank_state_t [NumBanks-1:0]``
     - The matcher watches ``aborted`` of its frame's bank
   * - ``regs_match_live``
     - in
     - ``pxt_live_t``
     - ``match_threshold`` is sampled on the SOF beat
   * - ``regs_match_tmpl_valid``, ``match_regs_tmpl_ready``
     - in, out
     - ``logic``
     - Template access handshake
   * - ``regs_match_tmpl_req``
     - in
     - ``pxt_tmpl_req_t``
     - One coefficient read or write
   * - ``match_regs_tmpl_rvalid``
     - out
     - ``logic``
     - One-cycle pulse with the read data
   * - ``match_regs_tmpl_rdata``
     - out
     - ``logic [15:0]``
     - Coefficient read
   * - ``match_regs_frame_done``, ``match_regs_frame_set``
     - out
     - ``logic``
     - One-cycle pulse when the EOF beat of a frame leaves, and that frame's
       ``ctx.cfg.tmpl_set``
   * - ``match_fit_valid``, ``match_fit_ready``
     - out, in
     - ``logic``
     - Fit-window stream handshake. Valid and the beat hold until ready.
   * - ``match_fit_beat``
     - out
     - ``pxt_fit_beat_t``
     - SOF, window row or EOF beat

Operation
---------

The matcher takes one frame at a time. It accepts the SOF beat of a frame
only after it has sent the EOF beat of the previous one, latches the frame
context and samples ``match_threshold``. The species count ``S`` and the
template sizes come from ``ctx.cfg`` and the template set from
``ctx.cfg.tmpl_set``, never from live registers. It then sends the SOF beat of
the fit stream and accepts candidates whenever they are offered, up to the
candidate EOF beat.

A species count of 0 is used as 1 and one above 4 as 4. A template size
``k`` is used as 9 when ``tmpl_size`` is 9 or more, as 7 when it is 7 or 8
and as 5 otherwise. The half size is ``h = (k - 1) / 2``.

Start rule
~~~~~~~~~~

Candidates are matched one after another in the order they arrived, which is
raster order. A candidate at row ``y`` is started only once a candidate at a
row of ``y + 7`` or more has arrived, or the candidate EOF beat has arrived.
Every candidate within six rows below it is then known, which the placement
rule below needs.

Window load
~~~~~~~~~~~

A started candidate at ``(cx, cy)`` needs frame rows ``cy - 7`` to ``cy + 7``
and columns ``cx - 7`` to ``cx + 7``. The matcher requests 15 segments, one a
cycle while ready is high, at row ``cy - 7 + r`` for ``r`` = 0 to 14 and at x
``(cx - 7)`` rounded down to an even number. Rows outside the window are
asked for too and come back invalid. The frame store holds a request for a
row that has not arrived yet, so you never see the watermark at this port.

A pixel of the neighbourhood is valid when the frame store marks its lane
valid and its code is neither 0x7FFF nor 0x8000. Invalid pixels are stored as
zero. Up to four candidates are in flight between their first read and their
last fit-window beat, so the window load and neighbour scan of one candidate
run while the MAC array works on an earlier one.

Search
~~~~~~

A placement of species ``s`` at offset ``(dx, dy)``, with ``dx`` and ``dy``
from -3 to +3, centres the template on the pixel ``(cx + dx, cy + dy)``.
Template coefficient ``t[i][j]`` (row ``i``, column ``j``, both below ``k``)
then lies on pixel ``(cx + dx - h + j, cy + dy - h + i)``.

A placement takes part in the search only if both of these hold:

* Its centre lies inside the frame window, ``0 <= cx + dx < W`` and
  ``0 <= cy + dy < H``.
* Its centre is nearer to this candidate than to any other candidate of the
  frame. The distance between two pixels is the Chebyshev distance,
  ``max(|x1 - x2|, |y1 - y2|)``. When the distances to this candidate and to
  another candidate are equal, the placement goes to the earlier of the two
  in raster order.

The offset (0, 0) always takes part. With the Chebyshev distance a later
candidate can take a placement only when it lies at most five rows below,
which the start rule covers.

The best offset of a species is the participating placement with the
highest score. Of equal scores the first in raster order of the placement
centres wins (smallest ``dy``, then smallest ``dx``). The best species is the
one with the highest best score, and of equal scores the lowest species
number wins.

Acceptance and the ion cap
~~~~~~~~~~~~~~~~~~~~~~~~~~

A candidate is accepted as an ion when its best score is greater than or
equal to ``match_threshold``, both taken as signed Q1.15. At most 64 ions are
sent per frame. A 65th and later accepted candidate is dropped, and the fit
EOF beat then carries ``status.ion_overflow``.

Fit windows
~~~~~~~~~~~

Per frame you see the SOF beat with the context of the candidate SOF beat
(``ion`` and ``row`` zero), then ``k`` row beats for each accepted ion of
species ``k`` in candidate order, then the EOF beat with the context of the
candidate EOF beat and ``ion_overflow`` ORed in (``ion`` and ``row`` zero).
The context of a row beat is that of the SOF beat, and ``ion`` is the same on
every row beat of one ion. The window of an ion is centred on
``(x, y) = (cx + dx, cy + dy)`` of its best species and always lies inside
the 15 x 15 neighbourhood, so it comes from the stored pixels without a
second read of the frame store.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``species``
     - Best species
   * - ``scores[s]``
     - Best score of species ``s``, or 0x8000 for ``s >= S``
   * - ``best_score``
     - ``scores[species]``
   * - ``margin``
     - ``min(best_score - runner_up, 0x7FFF)``, where ``runner_up`` is the
       highest best score of the other species below ``S``, or -1.0 when
       ``S = 1``
   * - ``x``, ``y``
     - Window centre in frame-window coordinates
   * - ``amplitude``
     - Code of the centre pixel minus ``background``, saturated to signed 16
       bits, or 0 when the centre pixel is flagged
   * - ``background``
     - The candidate's background
   * - ``row.row``, ``row.last``
     - Row ``r`` from 0 to ``k - 1``, and ``last`` on ``r = k - 1``
   * - ``row.pix[c]``, ``row.valid[c]``
     - Pixel ``(x - h + c, y - h + r)`` and its valid bit for ``c < k``. An
       invalid pixel, and every ``c >= k``, has both zero.

Template table
~~~~~~~~~~~~~~

The matcher holds two sets of 4 species by 9 rows by 9 columns of signed
16-bit coefficients. A frame reads the set of its ``ctx.cfg.tmpl_set``.

The registers present one request at a time on ``regs_match_tmpl_req`` and
hold it until ``match_regs_tmpl_ready``. A write is taken in any cycle in
which no read is waiting for its answer, and needs no answer. A read is taken
only in a cycle in which the MAC array does not read the table. A waiting
read holds the MAC array for one cycle before its next candidate, so it
waits at most until the current candidate has left the array (``Tc``
cycles, below), and each read adds one cycle to the frame. It is answered by
one ``match_regs_tmpl_rvalid`` pulse with the coefficient two cycles after it
was taken, and ready stays low until then. A
request with ``row`` or ``col`` at or above 9 writes nothing and reads 0.

The table is not reset. Software must load the coefficients of a set before
it commits that set. The registers refuse a write to a set that a frame in
flight uses, so the matcher never reads a coefficient in the cycle it is
written.

Bank release and aborts
~~~~~~~~~~~~~~~~~~~~~~~

The matcher releases the frame's bank once, after the candidate EOF beat has
arrived and the last read request of the frame has been accepted. The bank
is complete by then, because the detector sends its EOF beat only after the
bank is complete. A frame without candidates releases its bank as soon as the
candidate EOF beat arrives.

A frame is aborted for the matcher when its bank shows ``aborted`` before the
release, or a read returns ``aborted``. From that cycle no further candidate
is started and no further ion is begun. An ion already begun (its centre pixel
read) completes its rows. Candidates still arriving are taken and dropped, so
the detector never waits. Once the candidate EOF beat has arrived and the
candidates in flight have drained, the matcher releases the bank and sends the
EOF beat with ``status.aborted`` set. The ions sent are therefore a prefix of
those of the complete frame.

Backpressure and reset
~~~~~~~~~~~~~~~~~~~~~~

``det_match_ready`` is low from the candidate EOF beat of a frame until the
fit EOF beat of that frame has left, and high otherwise. Fit-stream
backpressure stalls only the start of further candidates, because
at most four are in flight. A candidate already in the MAC array always
finishes.

While ``rst_n`` is low and in the first cycle after it rises no port accepts
a transfer, and every valid and pulse output is low. Reset ends the frame in
progress without an EOF beat and frees nothing in the frame store, which is
reset with the rest of the block. The
template table keeps its contents.

Score arithmetic
----------------

For one placement, let ``V`` be the set of template positions ``(i, j)``
with ``i, j < k`` whose pixel ``p`` is valid (inside the window and not
flagged), and ``t`` the coefficient. The pixel code is taken as a signed
16-bit integer. Over ``V``:

.. code-block:: text

   n   = |V|
   St  = sum t        Stt = sum t*t
   Sp  = sum p        Spp = sum p*p        Stp = sum t*p

   num = n*Stp - St*Sp
   vt  = n*Stt - St*St
   vp  = n*Spp - Sp*Sp

   score = num / sqrt(vt * vp)     if vt > 0 and vp > 0
   score = 0                       otherwise

This is the mean-subtracted NCC over the valid pixels, so a template clipped
at the window edge or over flagged pixels is renormalized over the pixels
that remain. All sums, ``num``, ``vt`` and ``vp`` are exact integers in the
hardware (they fit in 46 bits), so the zero-variance case is decided exactly.

The reported score is signed Q1.15. The hardware computes
``1/sqrt(vt)`` and ``1/sqrt(vp)`` separately with ``pxt_rsqrt`` (a seed
table of 48 entries and two Newton-Raphson steps on an 18-bit mantissa),
multiplies and rounds to the nearest code (half up), saturating to -32768 and
32767.
The score code differs from ``round(32768 * score)`` computed in float64, then
clamped to the same range, by at most 2 LSB.

Because of that tolerance the best offset or best species can differ from a
float64 choice when two scores lie within 4 LSB of each other. A model check
should accept any choice whose float64 score is within 4 LSB of the float64
best, and then compare ``x``, ``y``, the window and ``amplitude`` for the
choice the hardware made.

Timing
------

The unit runs at 333 MHz. The MAC array keeps each product as two partial
products (the coefficient times the low and the high byte of the pixel) and
joins them in the first level of the adder tree, and adder trees take two
levels a stage. A wider product takes a copy of its operands, forms the
partial products of three slices of one operand in the next stage and adds
them over the two stages after. The reciprocal square root takes 13 stages,
and each RAM output is registered before use.

A candidate occupies the MAC array for

.. code-block:: text

   Tc = 7 * sum over s < S of max(k_s, 7)  cycles

which is 252 at four 9 x 9 templates and 49 at one 5 x 5 template. A 5 x 5
template still takes 7 cycles for each vertical offset, because the 7
placements of one vertical offset are normalized one a cycle. The array takes
the next candidate in the following cycle when its window is loaded, so 64
candidates at four 9 x 9 templates take 16,128 cycles of the array.

When candidates arrive faster than they are matched, with their rows present,
the fit stream always ready and no candidate having more than 40 other
candidates within 6 pixels, a frame of ``C`` candidates takes at most
``C * Tc + 200`` cycles from its candidate SOF beat to its fit EOF beat, plus
one cycle for each template read taken during the frame. A
candidate at ``(cx, cy)`` is started no earlier than the arrival of the
start rule's candidate or EOF beat, so at the end of a frame the last
candidates start at the candidate EOF beat.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Buffer
     - Size
     - Contents
   * - Template table (``pxt_ram_1r1w``)
     - 9 x 72 x 16 bits
     - One memory a column, so a register write needs no read-modify-write.
       Each is small enough for the wrapper to build from flops.
   * - Window memories (``pxt_ram_1r1w``)
     - 2 x 64 x 255 bits
     - Four 15 x 15 neighbourhoods with valid bits, one copy for the MAC
       array and one for the fit windows
   * - Candidate table (flops)
     - 128 x 16 bits
     - Positions of the frame's candidates for the neighbour compare
   * - Background memory (``pxt_ram_1r1w``)
     - 128 x 16 bits
     - Background of each candidate

Verification
------------

The matcher has a testbench of its own in ``dv/units/match``, written from
this chapter with a float64 model. The checker ``pxt_matcher_chk`` is bound
to the unit and checks the handshakes of its outputs, that the fit stream of
every frame has one SOF beat, whole windows and one EOF beat, that read
requests use an even x, that the bank is released once per frame, and that a
template read is answered by exactly one pulse before the next request is
taken.
