Interface
=========

This note specifies what is seen at the ports and registers of ``hsr_enc`` and
``hsr_dec``. The bitstream on the chunk stream is in ``bitstream.rst``.

Parameters
----------

=====================  =======  =======  =====================================
parameter              large    small    meaning
=====================  =======  =======  =====================================
``NUM_SLICES``         8        2        slice engines
``PIXELS_PER_BEAT``    8        2        pixels per pixel-stream beat
``MAX_SLICE_WIDTH``    960      1280     widest slice
=====================  =======  =======  =====================================

Ports of hsr_enc
----------------

=====================  =====  ==========================  =======================
port                   dir    width                       meaning
=====================  =====  ==========================  =======================
``clk``                in     1                           clock
``rst_n``              in     1                           asynchronous reset, low
``s_axis_tvalid``      in     1                           pixel beat valid
``s_axis_tready``      out    1                           pixel beat accepted
``s_axis_tdata``       in     ``36 x PIXELS_PER_BEAT``    pixels, pixel 0 in the
                                                          low 36 bits
``s_axis_tuser``       in     1                           first beat of a frame
``s_axis_tlast``       in     1                           last beat of a line
``m_axis_tvalid``      out    1                           chunk beat valid
``m_axis_tready``      in     1                           chunk beat accepted
``m_axis_tdata``       out    256                         chunk data
``m_axis_tkeep``       out    32                          byte lanes of the chunk
``m_axis_tlast``       out    1                           last beat of a chunk
``m_axis_tuser``       out    1                           first beat of a frame
``psel`` ..            in     APB4                        register port
``irq``                out    1                           level interrupt
=====================  =====  ==========================  =======================

The APB4 signals are ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``,
``pwdata[31:0]``, ``pstrb[3:0]`` and ``pprot[2:0]`` in, and ``pready``,
``prdata[31:0]`` and ``pslverr`` out.

Ports of hsr_dec
----------------

The decoder has the same clock, reset, APB4 and ``irq`` ports. Its
``s_axis`` is the 256-bit chunk stream (``tdata``, ``tkeep``, ``tlast``,
``tuser``) and its ``m_axis`` the pixel stream (``tdata`` of
``36 x PIXELS_PER_BEAT`` bits, ``tuser`` on the first beat of a frame,
``tlast`` on the last beat of each line). Decoded samples are in the input
format, with the bits above the sample depth zero.

Streams
-------

Both streams follow AXI4-Stream. A beat moves when ``tvalid`` and ``tready``
are both high at a rising edge. A source holds ``tvalid`` and its payload
until the beat moves. ``tready`` may change at any time.

A pixel frame is ``H`` lines of ``S x W / PIXELS_PER_BEAT`` beats each. The
first beat carries ``tuser`` and the last beat of every line ``tlast``.
A chunk frame is ``H x S`` chunks in the order of ``bitstream.rst``.

Register map
------------

Registers are 32 bits at word addresses. Unused bits read as zero and ignore
writes. Writes honour ``pstrb``. An access outside the map completes with
``pslverr`` high, and a write to it has no effect. Every access completes in
two cycles (setup and one access cycle), ``pready`` high in the access cycle.

Fields marked *shadowed* are written into the staging copy and reach the
logic at the next accepted frame start (``architecture.rst``, configuration
banks). A read returns the staging copy.

==========  ===============  ======  ==========================================
address     register         access  fields
==========  ===============  ======  ==========================================
0x000       ``ID``           RO      ``0x48534501`` (encoder),
                                     ``0x48534402`` (decoder)
0x004       ``VERSION``      RO      ``0x00010000``
0x008       ``BUILD``        RO      [3:0] ``NUM_SLICES``, [7:4]
                                     ``PIXELS_PER_BEAT``, [26:16]
                                     ``MAX_SLICE_WIDTH``
0x010       ``CTRL``         RW      [0] ``ENABLE``, [1] ``UPDATE_HOLD``
0x014       ``STATUS``       W1C     event and error bits, below
0x018       ``IRQ_ENABLE``   RW      one enable per ``STATUS`` bit
0x01C       ``IRQ_PENDING``  RO      ``STATUS & IRQ_ENABLE``
0x020       ``FRAME_COUNT``  RO      [31:0] frames completed, wrapping
0x024       ``SLICE_ERR``    W1C     decoder: [``NUM_SLICES``-1:0] slice
                                     error per slice; encoder: reads zero
0x028       ``CFG_REFUSAL``  RO      reasons of the last refused frame, below
0x040       ``FORMAT``       RW sh.  [1:0] ``BIT_DEPTH`` (0: 8, 1: 10,
                                     2: 12), [2] ``YCBCR``, [3] ``PQ_EN``,
                                     [4] ``BP_EN``, [5] ``ICH_EN``
0x044       ``GEOMETRY``     RW sh.  [3:0] ``SLICES``, [26:16]
                                     ``SLICE_WIDTH``
0x048       ``HEIGHT``       RW sh.  [12:0] ``SLICE_HEIGHT``, [28:16]
                                     ``FRAME_HEIGHT``
0x04C       ``RATE``         RW sh.  [8:0] ``BPP_X16``
0x050       ``RC_MODEL``     RW sh.  [15:0] ``M``, [31:16] ``I``
0x054       ``RC_QP``        RW sh.  [4:0] ``QP_BASE``, [11:8]
                                     ``FLAT_DELTA``, [15:12] ``ACT_DELTA``,
                                     [25:16] ``ACT_TH``, [29:28]
                                     ``ICH_SHIFT``
0x058       ``FLAT``         RW sh.  [11:0] ``FLAT_TH``
0x05C       ``RAMP``         RW sh.  [7:0] ``RAMP_STEP``
0x060       ``START_EXTRA``  RW sh.  [15:0] extra start bits (decoder; the
                                     encoder stores and ignores it)
0x080+4j    ``RC_TH[j]``     RW sh.  j = 0..7: [15:0] ``RC_TH[2j]``,
                                     [31:16] ``RC_TH[2j+1]`` (j = 7: low
                                     half only)
0x0A0+4j    ``RC_OFS[j]``    RW sh.  j = 0..3: ``RC_OFS[4j+i]`` in bits
                                     [8i+5:8i], signed
0x0B0+4j    ``PQ_THR[j]``    RW sh.  j = 0..3: [11:0] ``PQ_THR[2j]``,
                                     [27:16] ``PQ_THR[2j+1]``
==========  ===============  ======  ==========================================

Reset values of the shadowed registers are those of 8-bit RGB at 8 bpp
(``rate_control.rst``, default tables), one slice of 192 pixels, a slice
height and frame height of 8 lines, ``BP_EN`` and ``ICH_EN`` set and
``PQ_EN`` clear. ``CTRL`` resets to zero.

STATUS bits
~~~~~~~~~~~

=====  ==================  ====================================================
bit    name                set when
=====  ==================  ====================================================
0      ``FRAME_DONE``      the last chunk (encoder) or the last pixel beat
                           (decoder) of a frame has been sent
1      ``CFG_REFUSED``     a frame start found its configuration outside the
                           limits
2      ``SHORT_LINE``      encoder: a line ended early (``tlast`` before its
                           last beat); decoder: a slice error occurred
3      ``LONG_LINE``       encoder: a line had no ``tlast`` on its last beat;
                           decoder: a frame start came before the expected
                           number of chunks
4      ``EARLY_SOF``       encoder: a frame start came before the last line;
                           decoder: chunks came after the frame's last chunk
                           or without a frame start
5      ``EXTRA_LINES``     encoder: lines came after the frame's last line
=====  ==================  ====================================================

CFG_REFUSAL bits
~~~~~~~~~~~~~~~~

=====  ===================================================================
bit    reason
=====  ===================================================================
0      ``SLICES`` is 0 or above ``NUM_SLICES``
1      ``SLICE_WIDTH`` below ``MIN_SLICE_WIDTH`` (192) or above
       ``MAX_SLICE_WIDTH``
2      ``SLICE_WIDTH`` not a multiple of ``PIXELS_PER_BEAT``
3      ``BPP_X16`` outside 128 to 288
4      ``SLICE_HEIGHT`` is 0, or ``FRAME_HEIGHT`` is not a positive multiple
       of it
5      ``BIT_DEPTH`` is 3
6      ``I < f + 18``, ``M < I + X`` or ``M > 32767`` (``rate_control.rst``)
=====  ===================================================================
