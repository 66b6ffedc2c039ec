Interface specification
=======================

Pyroxenite-ICT takes one 16-bit camera pixel per clock, calibrates it, stores
the frame, detects ions, tracks them from frame to frame and writes one record
per frame to a ring in host memory. Events go to the pulse sequencer on a
64-bit result stream. Software configures the block over APB and is told of
records and faults by one interrupt.

Everything runs on one clock (``clk``, 333 MHz) and one active-low
asynchronous reset (``rst_n``). The pixel stream, APB, the AXI4 manager and the
result stream are all synchronous to ``clk``. This chapter specifies what you
see at the ports and registers. The unit chapters (:doc:`ingest`,
:doc:`detector`, :doc:`tracking`, :doc:`results`) define the arithmetic
exactly.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously inside
   * - ``s_axis_pix_tvalid``
     - in
     - 1
     - Pixel stream valid
   * - ``s_axis_pix_tready``
     - out
     - 1
     - Pixel stream ready
   * - ``s_axis_pix_tdata``
     - in
     - 16
     - Raw pixel, unsigned
   * - ``s_axis_pix_tuser``
     - in
     - 1
     - Start of frame, on the first pixel of a frame
   * - ``s_axis_pix_tlast``
     - in
     - 1
     - End of line, on the last pixel of every line
   * - ``m_axi_aw*``
     - out/in
     - 
     - Write address: ``awvalid``, ``awready``, ``awid`` (4, always 0),
       ``awaddr`` (32), ``awlen`` (8), ``awsize`` (always 3), ``awburst``
       (always INCR), ``awlock`` (0), ``awcache`` (0x3), ``awprot`` (0),
       ``awqos`` (0)
   * - ``m_axi_w*``
     - out/in
     - 
     - Write data: ``wvalid``, ``wready``, ``wdata`` (64), ``wstrb`` (8,
       always all ones), ``wlast``
   * - ``m_axi_b*``
     - in/out
     - 
     - Write response: ``bvalid``, ``bready``, ``bid`` (4), ``bresp`` (2)
   * - ``m_axi_ar*``
     - out/in
     - 
     - Read address, same fields as the write address
   * - ``m_axi_r*``
     - in/out
     - 
     - Read data: ``rvalid``, ``rready``, ``rid``, ``rdata`` (64), ``rresp``,
       ``rlast``
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control
   * - ``paddr``
     - in
     - 16
     - APB byte address
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - APB write strobes
   * - ``pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error
   * - ``m_axis_res_tvalid``
     - out
     - 1
     - Result stream valid
   * - ``m_axis_res_tready``
     - in
     - 1
     - Result stream ready
   * - ``m_axis_res_tdata``
     - out
     - 64
     - Event message
   * - ``m_axis_res_tlast``
     - out
     - 1
     - Always 1 with ``tvalid``, every event is one beat
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

The AXI4 read channel carries the calibration fetch alone, and the write
channels carry the records alone. Reads use ID 0 and expect their responses
in order. The read bursts are described in :doc:`ingest` (Memory reads).
While ``CAL_CTRL.MAP_ENABLE`` is 0 and no frame with maps is running, the
block starts no read.

Pixel stream
------------

A frame is ``HEIGHT`` lines of ``WIDTH`` pixels taken from the active
configuration (see `Configuration and commit`_). The first pixel has
``tuser`` set and the last pixel of every line has ``tlast`` set. The block
takes one pixel per clock, back to back across lines and frames. It holds
``tready`` low in reset and for the first cycles after it (see `Reset`_). When a
start of frame cannot begin at once (no frame bank is free, or a commit is
being captured), the block takes that pixel into a holding register and holds
``tready`` low until the frame begins (see :doc:`ingest`).

A frame that breaks these rules is malformed. It is aborted, nothing of it is
reported except its counter and an error event, and pixels are dropped until
the next ``tuser``. The causes are counted separately.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cause
     - Detected when
   * - Short line
     - ``tlast`` arrives on a pixel before the last pixel of a line
   * - Long line
     - The last pixel of a line arrives without ``tlast``
   * - Missing start
     - A pixel without ``tuser`` arrives while no frame is in progress and
       pixels are not being dropped after an abort
   * - Start in mid-line
     - ``tuser`` arrives on a pixel other than the first of a line while a
       frame is in progress
   * - Line count
     - ``tuser`` arrives on the first pixel of a line before all ``HEIGHT``
       lines of the frame in progress were received

A ``tuser`` that aborts a frame (start in mid-line, line count) also starts
the next frame with that pixel. A line beyond ``HEIGHT`` counts as a missing
start, because the frame before it is complete. Every pixel that carries
``tuser`` counts as a frame seen and takes the next frame number, whether the
frame completes or not, so aborted frames show as gaps in the record frame
numbers. A frame is accepted when its last line is taken without error.
Every accepted frame yields exactly one record in the ring or one counted
record overflow, in frame order.

While ``CTRL.ENABLE`` is 0 the block keeps ``tready`` high and discards every
pixel that is not part of a frame in progress, without counting it. A
discarded pixel puts the framing in the dropping state, so when software sets
``ENABLE`` in the middle of a camera frame, the block waits for the next
``tuser`` and counts no missing start. Enable is sampled in the cycle in
which a ``tuser`` pixel is taken, so a frame in progress when software clears
it is still completed or aborted by the usual rules, and a ``tuser`` pixel
taken while ``ENABLE`` was 1 that waits in the holding register still starts
its frame. A ``tuser`` that aborts such a frame is counted as usual but
starts no frame.

Reset
-----

While ``rst_n`` is low every ready and valid output is low (``s_axis_pix_tready``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``,
``m_axi_rready``, ``pready``, ``m_axis_res_tvalid``) and ``irq`` is low. A
reset discards all work in flight: the frame being received, frames being
processed, a record being written (its bursts are abandoned, so the host must
not rely on a slot that was not published), queued events and an APB
transfer in progress (it ends without ``pready``, and the bus master must
restart it). Every register returns to its reset value, which clears the
track table, the head and tail pointers and all counters. As AXI4 requires,
the memory behind ``m_axi`` is reset with the block, because a reset can
leave reads outstanding and write data taken ahead of its address.

Inside the block the reset is released on the second rising clock edge after
``rst_n`` rises. Counting cycle ``k`` as the cycle that ends at the k-th
rising edge after the rise, the ports open as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - First transfer after reset
   * - APB
     - A transfer whose setup phase is in cycle 3 or later runs normally. A
       transfer already under way in cycles 1 and 2 is taken as if its setup
       phase were in cycle 3. It ends in cycle 4, except for a template
       access or a level window read, which then takes the wait states of
       `Template table`_ or `Level window`_. Every
       template row is unwritten after reset, so such a write ends in cycle
       13 at the earliest and a read in cycle 6 at the earliest.
   * - Pixel stream
     - ``tready`` rises in cycle 4, so the first pixel is taken at the end of
       cycle 4 at the earliest.
   * - AXI4 manager and result stream
     - ``m_axi_bready`` and ``m_axi_rready`` rise in cycle 4. Otherwise quiet
       until the first record or event.

Registers
---------

Registers are 32 bits wide at word addresses. Every access completes with
``pready`` high in the access phase (no wait states) unless the table says
otherwise. A write takes effect at the end of its access phase, so no part
of the block sees the new value before the cycle after the one in which
``pready`` is high. ``pslverr`` is set, and a write has no effect, for an
address that is not in the map, a write to a read-only register, a write
with ``pstrb`` other than ``0xF``, an address whose two low bits are not 0,
and a write whose value the table marks as refused. Bits that the table does not name
are ignored on writes and read as 0. A refused write changes nothing, even
in the fields that were valid, and ``SH_TMPL`` and ``MOTION_RATE`` check all
four species fields whatever the species count. Accesses to the template
table and reads of the level window take wait states (see `Template table`_
and `Level window`_). The addresses and fields are given in
``include/pxt_regs.h``, which is the reference for software and the
testbench.

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x50585431
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010003
     - [31:16] ``MAJOR``, [15:0] ``MINOR``, release of the register map
       (release 1.0 read 0x00010000; 0x00010001 adds the state
       discriminator, 0x00010002 the micromotion estimator, 0x00010003
       rotating-frame tracking)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``. [1] ``COMMIT``, write 1 to request a commit of the
       shadow set, reads as 1 while the commit is pending. Writing 0 to
       ``COMMIT`` has no effect.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] ``COMMIT_PENDING``. [1] ``FRAME_ACTIVE``, a frame is being received.
       ``FRAME_ACTIVE`` reads 1 from the cycle after a frame starts to the
       cycle in which its last pixel, or the pixel that aborts it, is taken.
       [2] ``TMPL_SET``, the template set that the next frame uses.
       [3] ``RING_BUSY``, a frame is held or being received, or an accepted
       frame still owes its record (see `Moving the ring`_).
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - One bit per interrupt source (see `Interrupt`_)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per interrupt source
   * - 0x040
     - ``SH_MODE``
     - RW
     - 0x01010100
     - [1:0] ``MODE`` (0 linear chain, 1 2D crystal, 2 rotating 2D
       crystal). [14:8] ``ION_COUNT``
       1 to 64. [18:16] ``SPECIES`` 1 to 4. [26:24] ``FIT_ITERS`` 1 to 4.
       Other values of these fields are refused.
   * - 0x044
     - ``SH_TMPL``
     - RW
     - 0x00009999
     - Template size of species n in bits [4n+3:4n], 5, 7 or 9. Other
       values are refused.
   * - 0x048
     - ``SH_PSF``
     - RW
     - 0x18181818
     - PSF width of species n in bits [8n+7:8n], unsigned Q4.4 pixels, used
       by the fitter
   * - 0x04C
     - ``SH_WIN_ORIGIN``
     - RW
     - 0
     - [15:0] ``X0``, [31:16] ``Y0``, sensor coordinates of the window origin,
       used to index the calibration maps
   * - 0x050
     - ``SH_WIN_SIZE``
     - RW
     - 0x00400080
     - [9:0] ``WIDTH`` 16 to 512. [23:16] ``HEIGHT`` 8 to 128. Other values are
       refused.
   * - 0x054
     - ``SH_ROT_CENTER_X``
     - RW
     - 0
     - [23:0] ``ROT_CENTER_X``, x of the rotation centre in sensor
       coordinates, unsigned Q16.8 pixels (see :doc:`tracking`, Rotating
       mode)
   * - 0x058
     - ``SH_ROT_CENTER_Y``
     - RW
     - 0
     - [23:0] ``ROT_CENTER_Y``, y of the rotation centre, unsigned Q16.8
   * - 0x05C
     - ``SH_ROT_STEP``
     - RW
     - 0
     - [23:0] ``ROT_STEP``, expected turn of the crystal per frame, signed
       binary angle (2^24 a turn)
   * - 0x060 to 0x07C
     - ``ACT_*``
     - RO
     - as shadow
     - The active set, same layouts as 0x040 to 0x05C
   * - 0x080
     - ``CAL_CTRL``
     - RW
     - 0
     - [0] ``MAP_ENABLE``, offset and gain maps and the bad-pixel list
       (see :doc:`ingest`)
   * - 0x084
     - ``CAL_OFFSET``
     - RW
     - 0
     - [15:0] global offset in ADU
   * - 0x088
     - ``CAL_GAIN``
     - RW
     - 0x1000
     - [15:0] global gain, unsigned Q4.12 photoelectrons per ADU
   * - 0x08C
     - ``DET_BOX``
     - RW
     - 15
     - [3:0] box background width, odd, 3 to 15. Other values are refused.
   * - 0x090
     - ``DET_TAPS``
     - RW
     - 0x060F1B22
     - Gaussian taps, unsigned: [7:0] g0 (centre), [15:8] g1, [23:16] g2,
       [31:24] g3
   * - 0x094
     - ``DET_THRESHOLD``
     - RW
     - 0x000400
     - [23:0] detection threshold, signed, in filter output units
   * - 0x098
     - ``MATCH_THRESHOLD``
     - RW
     - 0x4000
     - [15:0] NCC acceptance threshold, Q1.15, used by the template matcher
   * - 0x09C
     - ``TRACK_GAIN``
     - RW
     - 0x4080
     - [7:0] ``ALPHA``, [15:8] ``BETA``, unsigned Q0.8 predictor gains
   * - 0x0A0
     - ``TRACK_COAST``
     - RW
     - 0x03030303
     - Coast limit of species n in bits [8n+7:8n], frames a track of that
       species may coast before it is lost. 255 means never lost.
   * - 0x0A4
     - ``ASSIGN_SKIP``
     - RW
     - 0x01000100
     - [15:0] ``SKIP_SITE``, cost of a site with no ion. [31:16]
       ``SKIP_ION``, cost of an ion left unmatched.
   * - 0x0A8
     - ``ACQUIRE``
     - RW
     - 0x00030800
     - [15:0] margin, Q1.15. [19:16] consecutive frames, used by order
       acquisition
   * - 0x0AC
     - ``REORDER``
     - RW
     - 0x00020800
     - [15:0] margin, Q1.15. [19:16] consecutive frames, used by the
       permutation search
   * - 0x0B0
     - ``FIT_CONVERGE``
     - RW
     - 0x0010
     - [15:0] convergence threshold, Q8.8 pixels, used by the fitter
   * - 0x0C0
     - ``RING_BASE``
     - RW
     - 0
     - Byte address of slot 0. Bits [10:0] must be 0. Refused while
       ``ENABLE`` or ``STATUS.RING_BUSY`` is 1, or when bits [10:0] are not
       0.
   * - 0x0C4
     - ``RING_SLOTS``
     - RW
     - 2
     - [15:0] number of slots, 2 to 65535. A write sets ``RING_HEAD`` and
       ``RING_TAIL`` to 0. Refused while ``ENABLE`` or ``STATUS.RING_BUSY``
       is 1, or out of range.
   * - 0x0C8
     - ``RING_HEAD``
     - RO
     - 0
     - [15:0] next slot the block writes
   * - 0x0CC
     - ``RING_TAIL``
     - RW
     - 0
     - [15:0] next slot the host reads. Refused when not below
       ``RING_SLOTS``.
   * - 0x0E0
     - ``CAL_OFFSET_BASE``
     - RW
     - 0
     - Byte address of the offset map. Refused when bits [2:0] are not 0.
   * - 0x0E4
     - ``CAL_GAIN_BASE``
     - RW
     - 0
     - Byte address of the gain map. Refused when bits [2:0] are not 0.
   * - 0x0E8
     - ``CAL_STRIDE``
     - RW
     - 0
     - [15:0] bytes from one sensor row of a map to the next. Refused when
       bits [2:0] are not 0.
   * - 0x0EC
     - ``CAL_BAD_BASE``
     - RW
     - 0
     - Byte address of the bad-pixel list. Refused when bits [2:0] are not 0.
   * - 0x0F0
     - ``CAL_BAD_COUNT``
     - RW
     - 0
     - [15:0] number of list entries, 0 for no list
   * - 0x100 to 0x154
     - ``CNT_*``
     - RO
     - 0
     - Counters, see `Counters`_
   * - 0x180
     - ``STATE_ENABLE``
     - RW
     - 0
     - [3:0] state discrimination enabled for species 0 to 3 (see
       :doc:`state`)
   * - 0x184
     - ``STATE_APERTURE``
     - RW
     - 0x00005555
     - Aperture side of species n in bits [4n+3:4n], odd, 1 to 9. Other
       values are refused.
   * - 0x188
     - ``STATE_WEIGHT``
     - RW
     - 0x80808080
     - Threshold weight of species n in bits [8n+7:8n], unsigned Q0.8
   * - 0x18C
     - ``STATE_RATE``
     - RW
     - 0x00002222
     - Level rate k of species n in bits [4n+3:4n], levels move by 2^-k of
       the difference, 0 holds them
   * - 0x190 to 0x19C
     - ``STATE_DARK[0..3]``
     - RW
     - 0
     - [19:0] initial dark level of species n, signed Q15.4 photoelectrons
   * - 0x1A0 to 0x1AC
     - ``STATE_BRIGHT[0..3]``
     - RW
     - 0x00000640
     - [19:0] initial bright level of species n, signed Q15.4
   * - 0x1B0 to 0x1BC
     - ``STATE_BAND[0..3]``
     - RW
     - 0x3E800100
     - [15:0] ``LO`` and [31:16] ``HI``, least and greatest separation of
       the bright and dark levels of species n, unsigned Q12.4. Refused
       when ``LO`` is above ``HI``.
   * - 0x1C0 to 0x1CC
     - ``MOTION_BASE[0..3]``
     - RW
     - 0
     - [15:0] baseline of species n, unsigned Q4.12 px², subtracted from
       the fitted squared widths (see :doc:`fitter`, Width rounds)
   * - 0x1D0
     - ``MOTION_CTRL``
     - RW
     - 0
     - [1:0] ``ROUNDS``, width rounds after the position rounds, 0 (off),
       1 or 2; 3 is refused. [11:8] ``ENABLE``, estimator enabled for
       species 0 to 3
   * - 0x1D4
     - ``MOTION_RATE``
     - RW
     - 0x00003333
     - Averaging rate k of species n in bits [4n+3:4n], 0 to 7, the
       average moves by 2^-k of the difference once a track has taken
       2^(k-1) estimates, and faster before (see :doc:`tracking`,
       Micromotion averages). Values above 7 are refused.
   * - 0x1D8
     - ``MOTION_CONVERGE``
     - RW
     - 0x0040
     - [15:0] width convergence threshold, unsigned Q4.12 px²
   * - 0x1E0 to 0x1EC
     - ``MOTION_LIMIT[0..3]``
     - RW
     - 0x0040
     - [14:0] alarm limit of species n, unsigned Q6.9 px² (see
       :doc:`tracking`, Micromotion averages)
   * - 0x1F0
     - ``ROT_GAIN``
     - RW
     - 0x08
     - [7:0] ``BETA_R``, gain of the rate update in rotating mode,
       unsigned Q0.8
   * - 0x1F4
     - ``ROT_MIN``
     - RW
     - 3
     - [6:0] least number of matched tracks for an angle estimate, 1 to
       64. Other values are refused.
   * - 0x1F8
     - ``ROT_LIMIT``
     - RW
     - 0x040000
     - [22:0] greatest accepted ``|delta|``, binary angle (2^24 a turn)
   * - 0x1FC
     - ``ROT_RESIDUAL``
     - RW
     - 0x0100
     - [15:0] greatest accepted residual per matched track, unsigned Q8.8
       px²
   * - 0x200
     - ``ROT_COAST``
     - RW
     - 3
     - [3:0] consecutive rejected frames that declare the rotation lost, 1
       to 15. 0 is refused.
   * - 0x204
     - ``ROT_ANGLE``
     - RO
     - 0
     - [23:0] ``theta`` after the last rotating-mode frame, binary angle
   * - 0x208
     - ``ROT_RATE``
     - RO
     - 0
     - [23:0] ``omega`` after the last rotating-mode frame, signed binary
       angle per frame, sign-extended to bits [31:24]
   * - 0x400 to 0x4FC
     - ``GATE[0..63]``
     - RW
     - 0xFFFF
     - [15:0] gate of site or track n, in cost units (see :doc:`tracking`)
   * - 0x800 to 0xBFC
     - ``TRACK_LEVEL[0..63]``
     - RO
     - 
     - Level table of the state discriminator, word w of track n at
       ``0x800 + 16n + 4w``: 0 dark level, 1 bright level, 2 threshold,
       3 as :doc:`state` defines. A read waits for the discriminator, see
       `Level window`_. A read that meets a frame's level update returns
       each word from before or from after the update, which one is not
       defined (see `Where requests meet`_).
   * - 0x1000 to 0x1FFF
     - ``TMPL``
     - RW
     - 0
     - Template coefficients, see `Template table`_

Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~

Mode, ion count, species count, template sizes, PSF widths, fit iterations,
the frame window, the rotation centre and the rotation step form the
shadow set. You write the shadow registers
freely and then write ``CTRL.COMMIT``. The commit stays pending until the next
frame boundary, where the whole shadow set is copied into the active set in
one cycle and ``COMMIT_PENDING`` clears. The template set flips at the same
moment. A frame boundary is any of these:

* the cycle in which the last line of a frame is taken
* the cycle in which a frame is aborted, so a ``tuser`` that aborts a frame
  starts its own frame with the new set
* any cycle in which no frame is in progress, including while the block is
  disabled: a ``COMMIT`` write whose access phase is in cycle c is then
  captured in cycle c + 2, and ``ACT_*`` and ``COMMIT_PENDING`` show it from
  cycle c + 3

The block holds ``tready`` low for the cycle of the capture, so the start of
frame that follows always uses the captured set. A frame already in progress
keeps the set it started with, and every later unit uses the set recorded in
the frame's context, never the live registers. A shadow write in the same
cycle as a capture is not part of that capture and stays in the shadow set. A
``COMMIT`` write in the cycle of a capture leaves a new commit pending.

A change of ``MODE`` or ``ION_COUNT`` clears the track table when the first
frame with the new set reaches it. In rotating mode a change of
``ROT_STEP`` sets the rate and a change of the centre moves the lab
positions, and neither clears the tracks (see :doc:`tracking`, Rotating
mode).

Live parameters (``CAL_*``, ``DET_*``, ``MATCH_THRESHOLD``, ``TRACK_*``,
``ASSIGN_SKIP``, ``ACQUIRE``, ``REORDER``, ``FIT_CONVERGE``, ``STATE_*``,
``MOTION_*``, ``ROT_GAIN``, ``ROT_MIN``, ``ROT_LIMIT``, ``ROT_RESIDUAL``,
``ROT_COAST``, ``GATE``) take no
commit. Each unit samples the ones it uses when it starts a frame, so a write
takes effect for a given frame at a unit-dependent point. The calibration
fetch samples the map addresses, stride and list length when it starts to
read row 0 of a frame, which can be up to a frame ahead of ingest (see
:doc:`ingest`, Preparing a frame). To change them for a known frame, change
them while no frame is in flight and ``MAP_ENABLE`` is 0, or follow the
change with a commit, which makes the fetch read row 0 again.

Host ring
~~~~~~~~~

The ring has ``RING_SLOTS`` slots of 2 KiB at ``RING_BASE``. The block owns
``RING_HEAD`` and you own ``RING_TAIL``. The ring is empty when the two are
equal and full when ``RING_HEAD + 1`` equals ``RING_TAIL`` modulo
``RING_SLOTS``, so one slot is never used. The result writer handles one
record at a time. When it starts a record, after the previous record is
complete, it tests fullness with the value of ``RING_TAIL`` at that moment. If the ring is
full the record is not written and ``CNT_RECORD_OVERFLOW`` rises. Otherwise
it writes the record into slot ``RING_HEAD`` and advances ``RING_HEAD`` only
after every write response of the record has returned OKAY. A tail write
that arrives while a record is being written is taken into account by the
next record. A non-OKAY response counts a write error and a record overflow,
and the slot is not published, so the next record reuses it. Program
``RING_BASE`` and ``RING_SLOTS`` before you set ``ENABLE``.

Moving the ring
~~~~~~~~~~~~~~~

Frames that the block accepted before you cleared ``ENABLE`` still write
their records after it. ``STATUS.RING_BUSY`` tells you when they are done,
and ``RING_BASE`` and ``RING_SLOTS`` are refused while it or ``ENABLE`` is 1
in the setup phase of the write. Such a write gives ``pslverr`` and changes
nothing, so every record lands in the ring that was programmed when its frame
started. ``RING_BUSY`` reads 1 in every cycle in which any of these holds:

* a frame is being received (``STATUS.FRAME_ACTIVE``)
* a ``tuser`` pixel taken while ``ENABLE`` was 1 waits to start its frame
* an accepted frame has not yet had its record published or counted as a
  record overflow

An accepted frame owes its record from the cycle in which its last pixel is
taken. It stops owing it in the first cycle in which ``CNT_RECORDS`` or
``CNT_RECORD_OVERFLOW`` includes it, one cycle after ``RING_HEAD`` has
advanced for a published record. An aborted frame owes nothing. Reset
clears the bit. While ``ENABLE`` is 0 no new frame starts, so once the bit
reads 0 it stays 0 until you set ``ENABLE`` again.

To move the ring to a new buffer:

1. Write ``CTRL.ENABLE`` to 0.
2. Read ``STATUS`` until ``RING_BUSY`` is 0. ``RING_HEAD`` and the record
   counters then hold their final values.
3. Read the records from ``RING_TAIL`` up to ``RING_HEAD`` out of the old
   buffer.
4. Write ``RING_BASE``, then ``RING_SLOTS``. The ``RING_SLOTS`` write sets
   ``RING_HEAD`` and ``RING_TAIL`` to 0, so write it even when the slot count
   is unchanged.
5. Write ``CTRL.ENABLE`` to 1. Pixels up to the next ``tuser`` are dropped
   without a count (see `Pixel stream`_).

Interrupt
~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. A status
bit is set by its event and cleared by writing 1 to it. A bit is set in the
cycle in which the counter of its event rises. ``ORDER_ACQUIRED``, which has
no counter, is set before its event leaves on the result stream. When an
event and a clearing write meet in one cycle, the bit stays set.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``FRAME_DONE``
     - A record was published
   * - 1
     - ``MALFORMED``
     - A frame was aborted or a missing start was seen
   * - 2
     - ``OVERFLOW``
     - A record was dropped (ring full or write error)
   * - 3
     - ``WRITE_ERROR``
     - A record write returned a non-OKAY response
   * - 4
     - ``ION_LOST``
     - A track was lost
   * - 5
     - ``REORDER``
     - A reorder was declared
   * - 6
     - ``ORDER_ACQUIRED``
     - A site acquired its species
   * - 7
     - ``CAL_ERROR``
     - A row of a frame was calibrated with the global values after a
       read error
   * - 8
     - ``CAND_OVERFLOW``
     - A frame, not aborted, had more than 128 candidates
   * - 9
     - ``TMPL_REFUSED``
     - A template write was refused
   * - 10
     - ``EVENT_DROPPED``
     - A frame-done event was dropped

Counters
~~~~~~~~

Counters are 32 bits, read only, cleared by reset, and wrap.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Offset
     - Name
     - Counts
   * - 0x100
     - ``CNT_FRAMES_SEEN``
     - Pixels taken with ``tuser`` while enabled
   * - 0x104
     - ``CNT_FRAMES_ACCEPTED``
     - Frames whose last line was taken without error
   * - 0x108
     - ``CNT_ABORT_SHORT_LINE``
     - Short lines
   * - 0x10C
     - ``CNT_ABORT_LONG_LINE``
     - Long lines
   * - 0x110
     - ``CNT_ABORT_MISSING_START``
     - Missing starts
   * - 0x114
     - ``CNT_ABORT_SOF_MID_LINE``
     - Starts in mid-line
   * - 0x118
     - ``CNT_ABORT_LINE_COUNT``
     - Frames cut short by a start before their last line
   * - 0x11C
     - ``CNT_FLAGGED_PIXELS``
     - Pixels written to the frame store with a saturation code (0x7FFF or
       0x8000), including pixels of frames that are aborted later
   * - 0x120
     - ``CNT_CAL_ERRORS``
     - Rows calibrated with the global values after a read error
   * - 0x124
     - ``CNT_CAND_OVERFLOW``
     - Frames, not aborted, with more than 128 candidates
   * - 0x128
     - ``CNT_ION_OVERFLOW``
     - Frames, not aborted, with more than 64 ions
   * - 0x12C
     - ``CNT_RECORDS``
     - Records published
   * - 0x130
     - ``CNT_RECORD_OVERFLOW``
     - Records dropped, ring full or write error
   * - 0x134
     - ``CNT_WRITE_ERRORS``
     - Records with a non-OKAY write response
   * - 0x138
     - ``CNT_EVENTS_DROPPED``
     - Frame-done events dropped on a full event queue
   * - 0x13C
     - ``CNT_IONS_LOST``
     - Tracks lost
   * - 0x140
     - ``CNT_REORDERS``
     - Reorders declared
   * - 0x144
     - ``CNT_TMPL_REFUSED``
     - Template writes refused because their set was in use
   * - 0x148
     - ``CNT_STATE_DROPPED``
     - State report series dropped because the event queue had no room for
       the whole series or a pending register was occupied
   * - 0x14C
     - ``CNT_ROT_COASTED``
     - Rotating-mode frames with too few matched tracks for an angle
   * - 0x150
     - ``CNT_ROT_REJECTED``
     - Rotating-mode frames rejected by the lock rule
   * - 0x154
     - ``CNT_ROT_LOST``
     - Rotations declared lost

Template table
~~~~~~~~~~~~~~

The template matcher keeps two physical sets of templates, each of four
species by 9 x 9 signed 16-bit coefficients. A species of size k uses rows and
columns 0 to k - 1. The coefficient of species s, row r and column c lies at
``0x1000 + s * 0x400 + r * 0x40 + c * 4`` in bits [15:0]. A read returns it
sign-extended to 32 bits, and a write ignores bits [31:16]. An address with
r or c at 9 or above is unmapped.

The table itself is not reset. Instead the block keeps one written bit per
row (species and row of one set), which reset clears. A read from a row that
was not written since reset returns 0, and the first write to such a row
writes all nine coefficients of it, the others as 0. Every coefficient that
you did not write since reset therefore reads as 0. The matcher reads the
table directly, and a row that was never written holds an undefined value for
it, so you load every template you use before you commit its set.

Every access goes to the set other than ``STATUS.TMPL_SET``, taken in the
setup phase. That is the set that the next commit makes active. A frame uses
the set in its context and is in flight for that set from the cycle after
ingest starts it until the cycle in which the template matcher reports its
end, both included, aborted or not. A template write whose setup phase falls
while a frame is in flight for its set is refused: ``pslverr`` is set,
nothing is written, ``CNT_TMPL_REFUSED`` counts it and
``IRQ_STATUS.TMPL_REFUSED`` is set. Reads are never refused. Unmapped
addresses and partial strobes give ``pslverr`` and count nothing.

An accepted access takes wait states. A write completes in the cycle after
the matcher takes it, and a read in the cycle after its data returns, so
each has at least one wait state and more while the matcher uses the table
for its own frames. The first write to a row after reset is passed to the
matcher as nine writes, one a column, and completes in the cycle after the
last of them is taken (at least nine wait states).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Template write while a frame that uses the inactive set is in flight
       (after a commit, until the matcher has finished the last frame of the
       old set)
     - Refused and counted
   * - Template read while frames of either set are in flight
     - Returns the coefficient of the inactive set
   * - Template write whose setup phase is in the cycle in which ingest
       reports a frame start of its set
     - Refused
   * - Template write whose setup phase is in the cycle in which the matcher
       reports the last frame of its set as done
     - Refused, the next write is accepted
   * - Commit captured in the setup phase of a template access, or while it
       waits
     - The access completes on the set that was inactive at its setup
       phase, which is now the active set. Write the templates before you
       write ``COMMIT``, and wait for ``COMMIT_PENDING`` to clear before you
       write the next set.

Level window
~~~~~~~~~~~~

The window at 0x800 to 0xBFC reads the state discriminator's level table
directly. The register file passes a read to the discriminator as the
request ``regs_state_level_req`` with the address ``regs_state_level_addr``
(track n in the upper six bits, word w in the lower two), and holds both
until the discriminator answers with a one-cycle ``state_regs_level_ack``
and the word on ``state_regs_level_data``. The read completes in the cycle
after the answer, so it has at least one wait state, also when it was under
way at reset. A write to the window is refused at once with ``pslverr``,
whatever its strobes. It never reaches the discriminator and counts nothing.

Record format
-------------

A record is a 32-byte header followed by one 16-byte entry per programmed ion
(``ION_COUNT`` of the frame, ``N`` below), a motion section of one
8-byte word per programmed ion and two rotation words,
written as little-endian 64-bit words from
the start of its slot. Word ``k`` lies at slot address plus ``8k``. Entry
``n`` is words ``4 + 2n`` and ``5 + 2n``, its motion word is word
``4 + 2N + n``, and the rotation words are words ``4 + 3N`` and ``5 + 3N``.
A record of 64 ions is 198 words (1,584 bytes), inside the
2 KiB slot. Reserved bits are written as 0.

.. list-table:: Header
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - Frame number
   * - 0
     - 39:32
     - ``ION_COUNT`` of the frame
   * - 0
     - 47:40
     - Tracks held after the frame's update
   * - 0
     - 55:48
     - Ions received for the frame (at most 64)
   * - 0
     - 57:56
     - ``MODE`` of the frame: 0 linear, 1 2D, 2 rotating
   * - 1
     - 7:0
     - Frame status: [0] aborted (always 0 in a record), [1] calibration
       error, [2] candidate overflow, [3] ion overflow, [4] tracks cleared,
       [5] reserved, reads 0
   * - 1
     - 15:8
     - Tracks matched to an ion in this frame
   * - 1
     - 39:16
     - Total cost of the assignment
   * - 2
     - 26:0
     - Best hypothesis code (see :doc:`permutation`)
   * - 2
     - 27
     - Best hypothesis is eligible
   * - 2
     - 31:28
     - Consecutive frames of the best hypothesis
   * - 2
     - 55:32
     - Gain of the best hypothesis, signed
   * - 2
     - 56
     - Reorder declared in this frame
   * - 2
     - 57
     - One or more sites acquired their species in this frame
   * - 3
     - 26:0
     - Runner-up hypothesis code
   * - 3
     - 55:32
     - Gain of the runner-up, signed
   * - 3
     - 62:56
     - Sites with a confirmed species

.. list-table:: Entry n (words 4 + 2n and 5 + 2n)
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - 17:0
     - x position, unsigned Q10.8 pixels in window coordinates
   * - 0
     - 31:18
     - State count, signed whole photoelectrons (see :doc:`state`)
   * - 0
     - 49:32
     - y position, unsigned Q10.8
   * - 0
     - 53:50
     - State flags: [50] bright, [51] discriminated, [52] aperture
       clipped, [53] aperture saturated
   * - 1
     - 15:0
     - Best template score, Q1.15 (0 while ions are unfitted)
   * - 1
     - 31:16
     - Margin to the runner-up species, Q1.15
   * - 1
     - 37:32
     - Track index (the site in linear mode)
   * - 1
     - 39:38
     - Species
   * - 1
     - 47:40
     - Flags: [0] present, [1] coasting, [2] new, [3] unfitted, [4]
       converged, [5] clipped, [6] empty, [7] species confirmed
   * - 1
     - 55:48
     - Coast count
   * - 1
     - 57:56
     - Confirmed species, 0 when the species is not confirmed

Entry n describes site n in linear mode and track n in 2D mode. Entries past
the number of tracks held have only the empty flag and the track index set.
The entry stays 16 bytes and the slot stride 2 KiB. The state fields are 0
for a site that was not discriminated in the frame.

.. list-table:: Motion word of entry n (word 4 + 2N + n)
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Field
   * - 13:0
     - Average vx of the track, signed Q5.9 px²
   * - 27:14
     - Average vy of the track, signed Q5.9 px²
   * - 41:28
     - vx of the track's ion in this frame, signed Q5.9 px²
   * - 55:42
     - vy of the track's ion in this frame, signed Q5.9 px²
   * - 60:56
     - Estimate flags of the track's ion in this frame: [56] saturated,
       [57] singular, [58] clipped, [59] converged, [60] estimated
   * - 61
     - Alarm of the track after this frame
   * - 63:62
     - Reserved

The track table fills these words as :doc:`tracking` (Micromotion
averages) describes. In rotating mode the x and y of an entry are the
track's position turned by the frame's angle and placed in the window (see
:doc:`tracking`, Rotating mode). The word of an entry past the tracks held, and of a
track whose species has the estimator off in the frame, is 0. The frame
fields and flags are 0 for a track without an ion in this frame.

The two rotation words are 0 in linear and 2D mode. In rotating mode the
track table fills them as :doc:`tracking` (Rotation words) describes.

.. list-table:: Rotation words (words 4 + 3N and 5 + 3N)
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - 23:0
     - ``theta`` after the frame, binary angle (2^24 a turn)
   * - 0
     - 47:24
     - ``omega`` after the frame, signed binary angle per frame
   * - 0
     - 55:48
     - ``k``, frame-number distance from the last rotating-mode frame,
       saturating at 255
   * - 0
     - 62:56
     - Tracks used in the angle estimate
   * - 1
     - 23:0
     - ``delta``, signed binary angle
   * - 1
     - 47:24
     - Residual, unsigned Q16.8 px², saturating
   * - 1
     - 53:48
     - Status: [48] accepted, [49] coasted, [50] rejected, [51] lost, [52]
       acquired, [53] locked

Events
------

Every event is one 64-bit beat with ``tlast``.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Field
   * - 63:60
     - Kind: 0 frame done, 1 order acquired, 2 reorder, 3 ion lost, 4 error,
       5 order report, 6 state report, 7 motion, 8 rotation
   * - 59:56
     - Merged count: 0 for an event that went through the queue directly,
       otherwise the number of events that its pending register collected
       (1 for a single event), saturating at 15
   * - 55:32
     - Payload
   * - 31:0
     - Frame number

.. list-table:: Payloads
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Payload
   * - Frame done
     - [15:0] slot index of the published record
   * - Ion lost
     - [5:0] site (linear) or track (2D) that was lost
   * - Motion
     - [5:0] site (linear) or track (2D) whose alarm changed, its index in
       the frame's record. [6] 1 when the alarm rose, 0 when it fell
   * - Rotation
     - [0] the rotation locked (first accepted frame after a clear), [1]
       the rotation was declared lost
   * - Error
     - [3:0] cause: 0 short line, 1 long line, 2 missing start, 3 start in
       mid-line, 4 line count, 5 record write error, 6 calibration error.
       The frame number is that of the frame concerned (for a missing start,
       the number the next frame will take).
   * - Order acquired
     - [6:0] sites that acquired their species in the frame, [14:8] sites
       with a confirmed species after the frame, [22:16] sites held
   * - Reorder
     - [23:21] hypothesis kind, [20:15], [14:9] and [8:3] its first three
       indexes (see :doc:`permutation`)
   * - State report
     - [19:0] bright (bit 2j) and discriminated (bit 2j+1) of track
       10r + j, [22:20] report number ``r``, [23] last report (see
       :doc:`state`, State report)
   * - Order report
     - Six sites per report, site ``6r + j`` in bits [3j+2:3j] (confirmed
       flag above a 2-bit species), [21:18] report number ``r``, [22] last
       report. The frame number is that of the reorder reported.

The sequencer may hold the stream for as long as it likes. A frame-done event
that finds the event queue (eight entries) full is dropped and counted. Every
other kind changes the sequencer's picture of the crystal and is never lost.
When the queue is full such an event is merged into a pending register of its
kind, which keeps the frame number and payload of the latest event and counts
the merges. A rotation pending register keeps the OR of the payloads it
collected instead, so a loss followed by a lock shows both bits. Events leave in the order in which they were raised, except that
the events merged into one pending register leave as one message at the
position of the first of them. A frame-done event raised while any pending
register is occupied is dropped and counted.

Order reports are the exception. They never enter a pending register: the
queue takes a report only when it can be written straight into the queue
behind every earlier event, and otherwise the permutation search holds it.
After a reorder event has gone into a pending register, the search sends the
complete confirmed order as a numbered series of order reports before any
further reorder event (see :doc:`permutation`, Order-report series). A
reorder held by the search during a series can stand for several reorders,
and its merged count then gives their number even when it goes straight
into the queue. A held reorder that stands for one reorder has a merged
count of 0, as if it had not been held.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ``RING_BASE`` or ``RING_SLOTS`` write with ``ENABLE`` 0 while
       ``RING_BUSY`` is 1
     - Refused. The records still owed are written to the old ring.
   * - Shadow write and commit capture in one cycle
     - The capture takes the value before the write
   * - ``COMMIT`` write and a capture in one cycle
     - The capture completes and a new commit is pending
   * - ``RING_TAIL`` write while a record is being written
     - The record being written proceeds, and the new tail is used for the
       next fullness test
   * - ``RING_TAIL`` write whose access phase is in the cycle in which the
       result writer tests the ring for the next record
     - The test uses the tail before the write, so a record that the old
       tail finds full is dropped and counted. A write one cycle earlier is
       used. When the next record is waiting, the test falls in the cycle
       after the last write response of the record before it. For a
       published record that is the first cycle in which ``RING_HEAD`` has
       its new value.
   * - ``CTRL.ENABLE`` write whose access phase is in the cycle in which a
       ``tuser`` pixel is taken
     - The pixel sees ``ENABLE`` before the write. Setting ``ENABLE`` in that
       cycle starts no frame with that pixel, and the pixels up to the next
       ``tuser`` are dropped without a count. Clearing it in that cycle lets
       the frame start, and it is completed or aborted by the usual rules. A
       write one cycle earlier is seen by the pixel.
   * - Events raised by several units in one cycle
     - They enter the queue in this order: frame done or record write
       error, rotation, ion lost or motion, the errors of the pixel stream
       and calibration, order acquired or reorder. The track table raises
       at most one rotation, ion-lost or motion event a cycle. When the queue has room for only some of
       them, the earlier ones take it. An order report taken by the queue in
       that cycle goes behind the events of earlier cycles and ahead of
       these.
   * - A state report series and other events in one cycle
     - The series goes behind every other event of that cycle, and is taken
       only when all of its events fit and no pending register is
       occupied. Otherwise it is dropped whole and ``CNT_STATE_DROPPED``
       rises.
   * - ``MOTION_*`` write while frames are in flight
     - The fitter samples ``MOTION_CTRL``, ``MOTION_BASE`` and
       ``MOTION_CONVERGE`` when it starts to fit a frame, and the track
       table samples ``MOTION_CTRL``, ``MOTION_RATE`` and ``MOTION_LIMIT``
       at the frame's start beat. Which frame first sees a write is not
       defined, so change them between frames, when no frame is in flight.
   * - ``STATE_*`` write while frames are in flight
     - The discriminator uses the values it sampled when it took the frame's
       context. The programmed levels of the job that follows the frame
       come from the same sample.
   * - Level window read while a frame's levels are updated
     - The read never delays the update. Each word comes from before or
       from after the update of its track, and which one is not defined.
       Between the classification of a frame and the job that follows it,
       the tracks keep the old numbering with the new levels. From the
       moment a record is written until the next frame's last line is
       taken, the table does not change (see :doc:`state`, Reading the
       levels).
   * - ``ROT_GAIN``, ``ROT_MIN``, ``ROT_LIMIT``, ``ROT_RESIDUAL`` or
       ``ROT_COAST`` write while frames are in flight
     - The track table samples them at the frame's start beat, and which
       frame first sees a write is not defined
   * - ``ROT_ANGLE`` or ``ROT_RATE`` read while a frame is tracked
     - Returns the value after the last frame whose lock decision was
       made. The value after a frame is there before its first record word.
   * - ``IRQ_STATUS`` clear and the same event in one cycle
     - The bit stays set
   * - Counter read and increment in one cycle
     - The read returns the value before the increment
   * - Live parameter write while frames are in flight
     - Each unit uses the value it sampled at its own start of that frame,
       and which frame first sees the write is not defined
   * - Frame store write and read of one bank in one cycle
     - The write goes first, and the read is delayed but never lost
