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
``link_clk``           in     1                           link clock, release 2.0
``link_rst_n``         in     1                           asynchronous reset of
                                                          the link domain, low,
                                                          release 2.0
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

The tops of this release do not have ``link_clk`` and ``link_rst_n`` yet. In
release 2.0 the chunk stream ``m_axis`` runs on ``link_clk`` and the other
ports on ``clk`` (Link clock below).

Ports of hsr_dec
----------------

The decoder has the same clock, reset, APB4 and ``irq`` ports, and in release
2.0 the same ``link_clk`` and ``link_rst_n``, on which its ``s_axis`` then
runs. Its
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

Port timing
~~~~~~~~~~~

Every output port of both blocks is driven from a register, and no input
port reaches an output port through logic alone. Synthesis of each top
reports its input-to-output paths, and both tops have none.

=====================================  ======================================
output                                 driven from
=====================================  ======================================
``s_axis_tready``                      the ready register of the input skid
                                       buffer
``m_axis_*`` (encoder)                 the chunk packer's output register
``m_axis_*`` (decoder)                 the output stage
``pready``, ``pslverr``, ``prdata``    registers loaded at the end of the
                                       setup cycle (APB access)
``irq``                                the interrupt register
=====================================  ======================================

Each block takes its input stream through a skid buffer with one skid
register. ``s_axis_tready`` is high while that register is empty and
``CTRL.ENABLE`` is set, whatever beat is presented. A beat that moves goes on
in the same cycle when the splitter (encoder) or the chunk demux (decoder) can
take it, and otherwise waits in the skid register, with ``s_axis_tready`` low
from the next cycle until the block has taken it. Compared with release 1.0:

* ``s_axis_tready`` no longer depends on ``tvalid``, ``tuser`` or any other
  input in the same cycle.
* Wherever release 1.0 held a beat at the port with ``s_axis_tready`` low (a
  frame-start beat while its bank is prepared, the beat after a short line
  while the line is filled, a full slice FIFO or demux FIFO), the block now
  accepts that beat and holds it, and ``s_axis_tready`` falls at the next
  edge. It rises at the edge at which the block takes the held beat, one
  cycle before the next beat can move.
* ``s_axis_tready`` falls at the edge that ends the access cycle of a write
  that clears ``ENABLE`` and rises at the edge that ends the one that sets it,
  as in release 1.0. A beat held at that time stays in the skid register until
  ``ENABLE`` is set again.
* A beat that goes straight on costs no cycle, so the input latency is
  unchanged, and a beat held in the skid register reaches the block when it
  would have moved in release 1.0.

The decoder's pixel stream leaves through a two-entry output stage, so that
``m_axis_tvalid`` and the payload come from registers. It adds one cycle to
the decoder's latency and keeps one pixel per clock under any backpressure.
The stage holds up to two beats that the raster output has sent, and it
sends them whatever happens after, an aborted frame included.

Link clock
----------

The tops of this release do not have the link clock domain yet, and this
section specifies it for release 2.0. The other sections hold for both
releases where they do not say otherwise.

=========================================  ============  ============
ports                                      ``hsr_enc``   ``hsr_dec``
=========================================  ============  ============
``clk``, ``rst_n``, APB4, ``irq``          ``clk``       ``clk``
``s_axis_*``                               ``clk``       ``link_clk``
``m_axis_*``                               ``link_clk``  ``clk``
``link_clk``, ``link_rst_n``               ``link_clk``  ``link_clk``
=========================================  ============  ============

``link_clk`` is asynchronous to ``clk``. Both are timed at 480 MHz. The
blocks work as specified when ``link_clk`` runs at no less than half of
``clk``, at no more than ``clk``, and at no less than the beat rate of the
configured link, ``S x ceil(B / 256)`` beats in each line time with ``B`` the
largest ``B(L)`` of the frame. At 18 bpp and ``clk`` at 480 MHz this gives:

=====  ==================  ===========  ==========  ==========  ==============
build  timing              beats a      line time   beat rate   lowest
                           line         (cycles)                ``link_clk``
=====  ==================  ===========  ==========  ==========  ==============
large  product             544          1389        188 M/s     240 MHz
large  zero blanking       544          960         272 M/s     272 MHz
small  product             180          1562        55 M/s      240 MHz
small  zero blanking       180          1280        68 M/s      240 MHz
=====  ==================  ===========  ==========  ==========  ==============

This lower bound leaves no room for the decoder's frame-start hold. At
exactly the beat rate, the link brings a beat in every link cycle, and the
bits that arrive while the decoder holds its frame-start beat for the bank are
never caught up (Design review, L9). The margin that the range needs is not
yet specified.

Decoder start rule
~~~~~~~~~~~~~~~~~~

Software sets ``START_BITS`` by the rule of Rate control (START_BITS),
with the rate ``r`` counted in bits per ``clk`` cycle::

    r = r_link x f_link / f_clk

where ``r_link`` is the number of chunk bits that the link delivers in a
``link_clk`` cycle while it sends the engine's chunk (at most 256), and
``f_link / f_clk`` is the clock ratio, from 1/2 to 1. The crossing between the
domains adds nothing to the need. For example, a link that sends a beat in
each cycle of a ``link_clk`` at 270 MHz, with ``clk`` at 480 MHz, gives
``r = 144``. Then ``3 x r >= X`` for all formats, and the need is
``Fill + 256`` bits, 562 for 8-bit RGB.

Port timing and events
~~~~~~~~~~~~~~~~~~~~~~

Every output port still comes from a register of its domain, and no input
port reaches an output port within a cycle of either clock. Where release 2.0
differs from the rest of this note:

* The decoder's ``s_axis_tready`` follows ``CTRL.ENABLE`` through a two-flop
  synchronizer. It falls at the third rising edge of ``link_clk`` after the
  edge that ends the access cycle of the write that clears ``ENABLE``, or one
  edge later, and rises in the same way after the write that sets it.
* The decoder's frame start sends a request to the register block, which
  copies the staging copy when the request arrives. A write to a shadowed
  register or to ``UPDATE_HOLD`` reaches the frame when its access cycle ends
  before the edge at which the frame-start beat moves, and the next frame when
  it ends 2 ``link_clk`` cycles and 4 ``clk`` cycles after that edge or later.
  Between these it reaches one of the two. The bank preparation then adds a
  request and a grant crossing to the time the beat waits.
* Events that the link domain sees reach ``STATUS`` through a crossing. The
  encoder's ``FRAME_DONE``, and the decoder's ``SLICE_ERR`` and ``CRC_ERR`` bits
  of framing and CRC errors, ``SHORT_FRAME`` and ``EXTRA_CHUNKS``, are set at
  most 2 ``link_clk`` cycles and 4 ``clk`` cycles after the edge at which the
  beat that causes them moves (for a CRC failure, the edge at which the
  chunk's last beat enters its receive buffer), and one transfer later
  (3 cycles of each clock more) when the crossing is busy with an earlier
  event. Events that meet in one transfer set their bits in the same cycle.
  Two frame ends of the encoder in one transfer act in consecutive cycles, the
  older frame first, so ``FRAME_COUNT`` counts both. ``irq`` follows each bit
  one cycle later, as for the other events.
* ``LINK_RESET`` is set at most 4 ``clk`` cycles after ``link_rst_n`` falls
  while the ``clk`` domain is out of reset. It is not set when both domains
  leave a reset, whichever is released first.

Link clock below the range
~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``link_clk`` below the allowed range corrupts nothing and hangs nothing,
because no wait between the domains depends on the clock ratio, only on data or
room that the other side provides. In the encoder the chunk packer and the
crossings then carry fewer bits than the engines make, so the rate buffers
fill, the engines stall and ``s_axis_tready`` falls inside active lines. The
chunks stay exact. In the decoder the fronts wait for words inside lines, so
the raster output leaves gaps and sets ``UNDERRUN`` (Output underrun), as for a
link slower than the start rule was set for.

Registers
---------

Both blocks contain the same register block. Its registers are 32 bits wide
at word addresses, and only ``ID``, ``STATUS``, ``IRQ_ENABLE``, ``SLICE_ERR``
and ``CRC_ERR`` differ between the encoder and the decoder.

We use these access types:

* RO: read only. Writes are ignored and complete without error.
* RW: read and write, acting at once.
* W1C: read, and a write of one clears the bit. A write of zero has no effect.
* SH: read and write, shadowed. A write goes to the staging copy and reaches
  the logic at the next accepted frame start. A read returns the staging copy.

APB access
~~~~~~~~~~

Every access takes two cycles, a setup cycle and one access cycle with
``pready`` high. There are no wait states once the block is out of reset.
The block decodes ``paddr`` and ``pwrite`` in the setup cycle and loads
``pready``, ``pslverr`` and ``prdata`` at the edge that ends it, so all three
come from registers in the access cycle. ``paddr`` and ``pwrite`` must be
valid in the setup cycle and held through the access cycle, as APB4 requires.

* Addresses are decoded on ``paddr[11:2]``. ``paddr[1:0]`` and ``pprot`` are
  ignored.
* An access to an address outside the map completes with ``pslverr`` high in
  its access cycle. A write to it has no effect and a read returns zero.
* A write updates only the byte lanes whose ``pstrb`` bit is set. For a W1C
  register a lane with its strobe low clears nothing.
* Unused bits read as zero and ignore writes.
* ``prdata`` is zero outside the access cycle of a read.
* A read returns the register as it is in its access cycle, that is with
  every update made at the edge that ends the setup cycle. The read data is
  formed in the setup cycle from the next value of each register that events
  update. An update made at the edge that ends the access cycle shows in the
  next access.
* A write takes effect at the end of its access cycle.

Register map
~~~~~~~~~~~~

==========  ===============  ======  ==========================================
address     register         access  reset value
==========  ===============  ======  ==========================================
0x000       ``ID``           RO      ``0x48534501`` (encoder),
                                     ``0x48534402`` (decoder)
0x004       ``VERSION``      RO      ``0x00010002`` (release 1.2),
                                     ``0x00020000`` (release 2.0)
0x008       ``BUILD``        RO      ``0x03C00088`` (large),
                                     ``0x05000022`` (small)
0x010       ``CTRL``         RW      ``0x00000000``
0x014       ``STATUS``       W1C     ``0x00000000``
0x018       ``IRQ_ENABLE``   RW      ``0x00000000``
0x01C       ``IRQ_PENDING``  RO      ``0x00000000``
0x020       ``FRAME_COUNT``  RO      ``0x00000000``
0x024       ``SLICE_ERR``    W1C     ``0x00000000``
0x028       ``CFG_REFUSAL``  RO      ``0x00000000``
0x02C       ``CRC_ERR``      W1C     ``0x00000000``
0x040       ``FORMAT``       SH      ``0x00000070``
0x044       ``GEOMETRY``     SH      ``0x01200001``
0x048       ``HEIGHT``       SH      ``0x00080008``
0x04C       ``RATE``         SH      ``0x00000080``
0x050       ``RC_MODEL``     SH      ``0x18002000``
0x054       ``RC_QP``        SH      ``0x10101505``
0x058       ``FLAT``         SH      ``0x00000002``
0x05C       ``RAMP``         SH      ``0x00000020``
0x060       ``START_EXTRA``  SH      ``0x00000000``
0x064       ``START_LEVEL``  SH      ``0x00000000``
0x080+4j    ``RC_TH[j]``     SH      j = 0..7, below
0x0A0+4j    ``RC_OFS[j]``    SH      j = 0..3, below
0x0B0+4j    ``PQ_THR[j]``    SH      j = 0..3, below
==========  ===============  ======  ==========================================

Every other address in 0x000 to 0xFFC is outside the map (0x00C, 0x030 to
0x03C, 0x068 to 0x07C and 0x0C0 upwards).

The shadowed registers reset to 8-bit RGB at 8 bpp with the default tables of
``rate_control.rst``, one slice of 288 pixels, a slice height and frame height
of 8 lines, ``BP_EN``, ``ICH_EN`` and ``CRC_EN`` set and ``PQ_EN`` clear. The table
registers reset to:

=====  ==============  ==============  ==============
j      ``RC_TH[j]``    ``RC_OFS[j]``   ``PQ_THR[j]``
=====  ==============  ==============  ==============
0      ``0x06000200``  ``0x3C3C3A38``  ``0x00010001``
1      ``0x0E000A00``  ``0x003E3E3C``  ``0x00020002``
2      ``0x128010C0``  ``0x03030200``  ``0x00060004``
3      ``0x14001380``  ``0x08050503``  ``0x000C0008``
4      ``0x16001580``
5      ``0x180016A0``
6      ``0x1AC01940``
7      ``0x00001C20``
=====  ==============  ==============  ==============

Fields
~~~~~~

Reset values are decimal unless they have a prefix.

===============  =========  ===================  ======  ==========  ============================
register         bits       field                access  reset       meaning
===============  =========  ===================  ======  ==========  ============================
``ID``           [31:0]     ``ID``               RO      see map
``VERSION``      [15:0]     ``MINOR``            RO      2           release 1.2, 0 in
                                                                     release 2.0
\                [31:16]    ``MAJOR``            RO      1           2 in release 2.0
``BUILD``        [3:0]      ``NUM_SLICES``       RO      parameter
\                [7:4]      ``PIXELS_PER_BEAT``  RO      parameter
\                [26:16]    ``MAX_SLICE_WIDTH``  RO      parameter
``CTRL``         [0]        ``ENABLE``           RW      0           input stream accepted while
                                                                     set
\                [1]        ``UPDATE_HOLD``      RW      0           frame starts reuse the
                                                                     previous settings
``STATUS``       [6:0]      events               W1C     0           tables below, encoder bit 6
                                                                     reads zero
\                [7]        ``LINK_RESET``       W1C     0           release 2.0, tables below
``IRQ_ENABLE``   [6:0]      enables              RW      0           one per ``STATUS`` bit,
                                                                     encoder bit 6 reads zero
\                [7]        enable               RW      0           release 2.0, for
                                                                     ``LINK_RESET``
``IRQ_PENDING``  [6:0]      pending              RO      0           ``STATUS & IRQ_ENABLE``
\                [7]        pending              RO      0           release 2.0
``FRAME_COUNT``  [31:0]     ``FRAME_COUNT``      RO      0           frames completed, wrapping
``SLICE_ERR``    [S-1:0]    ``SLICE_ERR``        W1C     0           decoder: bit s for slice s
                                                                     (``S = NUM_SLICES``),
                                                                     encoder: reads zero
``CFG_REFUSAL``  [6:0]      reasons              RO      0           table below
``CRC_ERR``      [S-1:0]    ``CRC_ERR``          W1C     0           decoder: bit s for slice s,
                                                                     encoder: reads zero
``FORMAT``       [1:0]      ``BIT_DEPTH``        SH      0           0: 8, 1: 10, 2: 12 bits
\                [2]        ``YCBCR``            SH      0           YCbCr input, else RGB
\                [3]        ``PQ_EN``            SH      0           PQ flatness table
\                [4]        ``BP_EN``            SH      1           block prediction allowed
\                [5]        ``ICH_EN``           SH      1           colour history allowed
\                [6]        ``CRC_EN``           SH      1           chunk CRC in the last 32
                                                                     bits of every chunk
``GEOMETRY``     [3:0]      ``SLICES``           SH      1           slices per line ``S``
\                [26:16]    ``SLICE_WIDTH``      SH      288         ``W`` in pixels
``HEIGHT``       [12:0]     ``SLICE_HEIGHT``     SH      8           lines per slice row
\                [28:16]    ``FRAME_HEIGHT``     SH      8           lines per frame ``H``
``RATE``         [8:0]      ``BPP_X16``          SH      128         rate in 1/16 bit per pixel
``RC_MODEL``     [15:0]     ``M``                SH      8192        rate model size
\                [31:16]    ``I``                SH      6144        initial offset
``RC_QP``        [4:0]      ``QP_BASE``          SH      5
\                [11:8]     ``FLAT_DELTA``       SH      5
\                [15:12]    ``ACT_DELTA``        SH      1
\                [25:16]    ``ACT_TH``           SH      16
\                [29:28]    ``ICH_SHIFT``        SH      1
``FLAT``         [11:0]     ``FLAT_TH``          SH      2
``RAMP``         [7:0]      ``RAMP_STEP``        SH      32
``START_EXTRA``  [15:0]     ``START_EXTRA``      SH      0           decoder start bits, stored
                                                                     and ignored by the encoder
``START_LEVEL``  [15:0]     ``START_BITS``       SH      0           decoder start need in bits,
                                                                     0 for the release rule,
                                                                     stored and ignored by the
                                                                     encoder
``RC_TH[j]``     [15:0]     ``RC_TH[2j]``        SH      table
\                [31:16]    ``RC_TH[2j+1]``      SH      table       unused for j = 7
``RC_OFS[j]``    [8i+5:8i]  ``RC_OFS[4j+i]``     SH      table       i = 0..3, signed
``PQ_THR[j]``    [11:0]     ``PQ_THR[2j]``       SH      table
\                [27:16]    ``PQ_THR[2j+1]``     SH      table
===============  =========  ===================  ======  ==========  ============================

``ENABLE`` gates the input stream (``s_axis_tready`` is low while it is
clear). Clearing it pauses the input between beats and does not abort a
frame. The meaning of the rate-control fields is in ``rate_control.rst``.

``CRC_EN`` places a CRC-32C of the chunk in the last 32 bits of every chunk's
budget. The encoder writes it and the decoder checks it, and both blocks must
be set alike. Like every shadowed field it changes only at an accepted frame
start. With ``CRC_EN`` clear every chunk is bit for bit that of release 1.0
and every check of the configuration is as in that release. The field's bit
order, seed and check value are in ``bitstream.rst``.

Status
------

``STATUS`` collects events. A bit is set by its event and stays set until
software writes one to it. ``FRAME_DONE`` and ``CFG_REFUSED`` are the same on
both blocks. The other bits differ.

Encoder STATUS
~~~~~~~~~~~~~~

=====  ==================  ====================================================
bit    name                set when
=====  ==================  ====================================================
0      ``FRAME_DONE``      the last chunk beat of a frame has been sent
1      ``CFG_REFUSED``     a frame start found its configuration outside the
                           limits
2      ``SHORT_LINE``      a line ended early (``tlast`` before its last beat)
3      ``LONG_LINE``       a line had no ``tlast`` on its last beat
4      ``EARLY_SOF``       a frame start came before the frame's last line
5      ``EXTRA_LINES``     beats came after the frame's last line, or without
                           a frame start
7      ``LINK_RESET``      release 2.0: the link domain was reset while the
                           ``clk`` domain was not
=====  ==================  ====================================================

Decoder STATUS
~~~~~~~~~~~~~~

=====  ==================  ====================================================
bit    name                set when
=====  ==================  ====================================================
0      ``FRAME_DONE``      the last pixel beat of a frame has been sent
1      ``CFG_REFUSED``     a frame start found its configuration outside the
                           limits
2      ``SLICE_ERROR``     a slice error occurred (set with any ``SLICE_ERR``
                           bit)
3      ``SHORT_FRAME``     a frame start came before the expected number of
                           chunks
4      ``EXTRA_CHUNKS``    chunks came after the frame's last chunk, or without
                           a frame start
5      ``CRC_ERROR``       a chunk failed its CRC check (set with any
                           ``CRC_ERR`` bit)
6      ``UNDERRUN``        the raster output waited on an engine inside a line
7      ``LINK_RESET``      release 2.0: the link domain was reset while the
                           ``clk`` domain was not
=====  ==================  ====================================================

Encoder bit 6 reads zero. Bit 7 reads zero in releases 1.1 and 1.2 on both
blocks, and ``IRQ_ENABLE[7]`` and ``IRQ_PENDING[7]`` do too. ``LINK_RESET``
takes a free bit of the registers that already hold the events, so that
software clears and enables it like the others.

``SLICE_ERR`` is set per slice by the same events that set ``SLICE_ERROR``
and is cleared per bit by software. Clearing ``SLICE_ERR`` does not clear
``SLICE_ERROR`` and the reverse.

A chunk that fails its CRC check is a slice error. It sets ``SLICE_ERR[s]``
and ``SLICE_ERROR`` as every slice error does, and also ``CRC_ERR[s]`` and
``CRC_ERROR``, which name the cause. ``CRC_ERR`` and ``CRC_ERROR`` are cleared
apart from each other and from ``SLICE_ERR`` and ``SLICE_ERROR``.

``FRAME_COUNT`` counts ``FRAME_DONE`` events, whether or not the bit was
already set. It wraps from ``0xFFFFFFFF`` to zero and only a reset clears it.

Output underrun
~~~~~~~~~~~~~~~

Once a decoder line has started at the raster output, its beats leave one per
cycle as long as every engine decodes at one pixel per clock, which holds
when the link delivers each chunk at least at the rate that the start rule
was set for (``rate_control.rst``, Decoder start rule) and, in release 2.0,
``link_clk`` is in its allowed range (Link clock). A link slower than
that setting makes an engine wait for words, and the raster output can then
reach a word of the line that has not been written. It never reads such a
word. It holds ``m_axis_tvalid`` low until the word is written, which leaves a
gap inside the line, and then continues with the correct pixels. No pixel is
lost, repeated or stale.

``UNDERRUN`` is set two cycles after each cycle in which the raster output
had room to read the next word of a started line and that word was not
written. Seen at the port with ``m_axis_tready`` high, the bit is set at the
edge that ends the first cycle of the gap. Backpressure on ``m_axis`` alone
never sets it. With ``IRQ_ENABLE[6]`` set, ``irq`` rises one cycle after the
bit, as for every status event.

Interrupt
~~~~~~~~~

``irq`` is a level. It is high while any ``STATUS`` bit with its
``IRQ_ENABLE`` bit set is high, that is while ``IRQ_PENDING`` is not zero.
The output is registered, so ``irq`` in one cycle is
``|(STATUS & IRQ_ENABLE)`` of the cycle before.

The unit that sees an event registers it once before it reaches ``STATUS``.
When the beat that causes an event moves at a rising edge (for
``FRAME_DONE`` the last beat of a complete frame), the bit is set at the next
edge and ``irq`` rises at the edge after that. For a beat of the input stream
that waited in the skid buffer, the edge at which the block takes it counts
instead of the edge at which it moved at the port. Stream errors gives other
edges for the events of a frame start that ends a frame early. A W1C write
meets the event when its access cycle ends at the edge that sets the bit. ``irq`` falls at the edge after the
one that ends the access cycle of the write that clears the last pending bit
or its enable. ``irq`` is low during reset and in the first
cycles after it, because ``STATUS`` and ``IRQ_ENABLE`` reset to zero.

Frame start
-----------

When the first beat of a frame moves (``s_axis_tuser`` high), the register
block copies the staging copy and ``UPDATE_HOLD``. The beat waits in the input
skid buffer, with ``s_axis_tready`` low, while the block prepares the frame's
configuration bank:

#. The bank is loaded with that copy, or with the settings of the previous
   frame when the copied ``UPDATE_HOLD`` is set.
#. The values derived from the registers (groups per line, ``W x bpp_x16``,
   ``X``, ``f`` and ``Lmax``) are computed.
#. The configuration is checked against the limits below.

The register block takes 16 cycles for these steps, and the stream unit adds
its own request and grant cycles. The block then takes the beat from the skid
buffer and the frame runs with that bank. When its bank is free and no line is
still to be completed or frame abandoned, the block takes the frame-start beat
18 cycles after the edge at which it moved in the encoder, and 19 in the
decoder (18 for a refused frame). A write to a shadowed register or
to ``UPDATE_HOLD`` reaches the frame when its access cycle ends before the
edge at which the frame-start beat moves, and the next frame when it ends at
that edge or later.

A frame that passes the check keeps its bank busy until the last unit reading
it has finished (the chunk packer in the encoder, the raster output in the
decoder). There are two banks, and frames use them in turn starting with bank
0 after reset. When a frame starts while the bank it needs still holds an
earlier frame, its first beat waits in the skid buffer with ``s_axis_tready``
low until that frame has finished. This only happens with very short frames under long output
backpressure.

Refused frames
~~~~~~~~~~~~~~

A frame whose configuration fails a check is refused:

* ``CFG_REFUSED`` is set and ``CFG_REFUSAL`` is loaded with every failing
  reason of this frame.
* The frame is dropped. Its beats, the first included, are accepted and
  discarded up to the next frame start and set no other ``STATUS`` bit, and
  nothing of it reaches the output.
* Its bank is released at once and the bank order does not advance, so the
  next frame start loads the same bank again.

``CFG_REFUSAL`` keeps its value until the next refused frame. Accepted frames
and a write to ``STATUS`` leave it unchanged.

=====  ===============  ===================================================
bit    name             reason
=====  ===============  ===================================================
0      ``SLICES``       ``SLICES`` is 0 or above ``NUM_SLICES``
1      ``SLICE_WIDTH``  ``SLICE_WIDTH`` below ``MIN_SLICE_WIDTH`` (288) or
                        above ``MAX_SLICE_WIDTH``, or with ``CRC_EN`` set
                        and ``BPP_X16`` in range,
                        ``X + 18 x (G - 1) + f' > Bmin``
2      ``WIDTH_BEAT``   ``SLICE_WIDTH`` not a multiple of
                        ``PIXELS_PER_BEAT``
3      ``BPP``          ``BPP_X16`` outside 128 to 288
4      ``HEIGHT``       ``SLICE_HEIGHT`` is 0, or ``FRAME_HEIGHT`` is not a
                        positive multiple of it
5      ``BIT_DEPTH``    ``BIT_DEPTH`` is 3
6      ``RATE_MODEL``   ``I < f' + 18``, ``M < I + X`` or ``M > 32767``
                        (``rate_control.rst``)
=====  ===============  ===================================================

The names are those of the ``HSR_CFG_REFUSAL_*`` masks in ``sw/hsr_regs.h``.

``X`` and ``f`` are those of ``bitstream.rst`` for the frame's ``BIT_DEPTH``
and ``YCBCR``. With ``BIT_DEPTH`` 3 the 8-bit values are used. ``f'`` is
``f`` with ``CRC_EN`` clear and ``f + 32`` with it set, because the CRC field
is coded as part of the line-end flush. ``G`` is the number of groups per line
and ``Bmin = floor(W x bpp_x16 / 16)``. The width check of bit 1 keeps group 0
of a line free of the coarse rule. With ``CRC_EN`` set at 8 bpp it raises the
smallest accepted width to 296 on the large build and 294 on the small build
for 12-bit RGB, and leaves it at 288 for every other format. The reset values
form an accepted configuration with either value of ``CRC_EN``.

Update hold
~~~~~~~~~~~

While ``CTRL.UPDATE_HOLD`` is set, a frame start copies the bank of the last
accepted frame instead of the staging copy, so the frame runs with the complete
settings of the previous frame. Before the first accepted frame after reset
that bank holds the reset values. Software sets ``UPDATE_HOLD``, writes any
number of shadowed registers and clears it again, and no frame starts with
half an update. The staging copy is not changed by the hold.

Stream errors
-------------

Both blocks count beats against the frame's configuration and never take
their framing from a damaged stream. Every error sets its ``STATUS`` bit, and
the output stream stays well formed: whole lines of pixels with ``tlast`` on
each line's last beat, and chunks of exactly ``B(L)`` bits.

Encoder input
~~~~~~~~~~~~~

A line is ``S x W / PIXELS_PER_BEAT`` beats. The encoder counts them and
checks ``tlast`` and ``tuser`` against the count.

=====================  ========================================================
error                  what the encoder does
=====================  ========================================================
short line             ``tlast`` on a beat before the line's last beat sets
                       ``SHORT_LINE``. The encoder completes the line with
                       copies of the last pixel of that beat while the next
                       beat waits in the skid buffer, and the next beat starts
                       the next line.
long line              no ``tlast`` on the line's last beat sets
                       ``LONG_LINE``. The line ends at its counted last beat.
                       The beats that follow are accepted and discarded up to
                       and including the next beat with ``tlast``, or up to a
                       beat with ``tuser``, which is taken as a frame start.
                       These beats set no other bit, also when the long line
                       was the frame's last line.
early frame start      ``tuser`` before the frame's last line is complete sets
                       ``EARLY_SOF``. The beat is held in the skid buffer
                       with ``s_axis_tready`` low. A line in progress is
                       completed as for a short
                       line, with copies of the last pixel sent and without
                       setting ``SHORT_LINE``. The frame ends after that line.
                       The held beat then starts the new frame as any frame
                       start does, without waiting for the old frame to leave
                       the encoder. ``FRAME_DONE`` is set for the old frame
                       at the second edge after the last beat of its last
                       chunk moves, and no earlier than the fourth edge after
                       the frame-start beat moves, or at the next edge, as
                       for a complete frame, when the frame start falls
                       inside the frame's last line. The chunk stream holds
                       only the lines coded so far, so the decoder sees a
                       short frame. A frame start inside the last line leaves
                       the frame with all its lines, and the decoder sees a
                       complete frame.
extra lines            beats after the frame's last line and before the next
                       frame start, and beats after reset before the first
                       frame start, are accepted and discarded and set
                       ``EXTRA_LINES``.
=====================  ========================================================

A beat with both ``tuser`` and ``tlast`` set is a frame start whose first line
is short. It sets ``SHORT_LINE``, and ``EARLY_SOF`` only when it ends the
previous frame early. ``tuser`` on the first beat of a frame is never an
error.

Decoder input
~~~~~~~~~~~~~

A frame is ``H x S`` chunks. The decoder checks each chunk's ``tlast`` and
``tkeep`` against ``B(L)`` and counts chunks against the frame.

=====================  ========================================================
error                  what the decoder does
=====================  ========================================================
damaged chunk          a chunk whose ``tlast`` or ``tkeep`` disagrees with
                       ``B(L)``, and every syntax error of ``bitstream.rst``
                       (Slice errors), is a slice error of the chunk's slice.
                       ``SLICE_ERR[s]`` and ``SLICE_ERROR`` are set, the slice
                       outputs the fill value (zero samples) from the failing
                       group to the end of its slice row and decodes normally
                       from the next slice row. The chunk count goes on by
                       ``B(L)``, so the other slices stay exact.
CRC failure            with ``CRC_EN = 1``, a chunk whose CRC does not match
                       its field (``bitstream.rst``, Chunk CRC).
                       ``CRC_ERR[s]`` and ``CRC_ERROR`` are set together with
                       ``SLICE_ERR[s]`` and ``SLICE_ERROR``. The chunk is
                       damaged as one whose ``tlast`` or ``tkeep`` disagrees
                       with ``B(L)``: the pixels of its line that the engine
                       has already written are output as decoded, every later
                       line of the slice row is fill, and a chunk in a slice
                       row's last line is flagged without fill.
short frame            ``tuser`` before the frame's last chunk sets
                       ``SHORT_FRAME``. The beat is held in the skid buffer
                       with ``s_axis_tready`` low and the frame in progress is
                       abandoned. The raster output completes the pixel line
                       of that frame it is sending, if it has sent any beat of
                       it, with fill pixels and ``tlast``, and sends nothing
                       more of that frame. ``FRAME_DONE`` is not set for it,
                       and its bank is released. An earlier frame whose
                       chunks had all arrived is not affected and comes out
                       whole. A frame whose last pixel beat was sent
                       before the frame start keeps its ``FRAME_DONE``, and
                       the cut sets ``SHORT_FRAME`` alone. ``SHORT_FRAME`` is
                       set at the next edge after the frame-start beat moves,
                       or at the second edge when the beat before it moved at
                       the edge before. While earlier beats of the frame
                       still wait for room in a full receive buffer, it is
                       set only once the last of them has entered it. The
                       held beat then starts the new frame.
extra chunks           chunk beats after the frame's last chunk and before the
                       next frame start, and beats after reset before the
                       first frame start, are accepted and discarded and set
                       ``EXTRA_CHUNKS``.
=====================  ========================================================

A frame start in the middle of a chunk cuts that chunk. Its slice is not
flagged, because the whole frame is abandoned.

When a CRC failure meets another error on the same chunk, the outcome is:

* With a syntax error found while the chunk is decoded, the fill starts at the
  syntax error's group as in release 1.0, and ``CRC_ERR[s]`` and
  ``CRC_ERROR`` are set as well.
* A chunk whose ``tlast`` or ``tkeep`` disagrees with ``B(L)`` is not
  CRC-checked. Only its framing error is reported, with ``SLICE_ERR[s]``.
* A chunk cut by a frame start is not CRC-checked, so the short frame sets
  ``SHORT_FRAME`` alone. A chunk that arrived whole before the frame start is
  checked, and its failure is reported although its slice's next line never
  comes.

Chunks carry no slice number, so a chunk lost or inserted on the link shifts
the slice of every later chunk of the frame. With ``CRC_EN = 0`` the decoder
finds such a fault only through the slice errors and the short or long frame
that it causes. With ``CRC_EN = 1`` every shifted chunk fails its CRC, because
the seed names its line and slice. In both cases the decoder decodes exactly
again from the next frame start.

Resets
------

``rst_n`` resets the whole block asynchronously. It is released through a
two-flop synchronizer inside the block, and the register block keeps its port
closed for one more cycle. The encoder and the decoder have their own resets
and can be reset alone.

* While ``rst_n`` is low, and up to the third rising edge of ``clk`` after it
  rises, no port accepts a transfer. ``s_axis_tready``, ``pready``,
  ``m_axis_tvalid`` and ``irq`` are low. An APB access in that time waits
  with ``pready`` low. If ``rst_n`` rises close to an edge, the synchronizer
  can add one cycle.
* Every register returns to its reset value. Frames in flight are lost and
  both banks are free.
* After reset the block waits for a frame start. Beats that arrive before it
  are accepted and discarded, and set ``EXTRA_LINES`` (encoder) or
  ``EXTRA_CHUNKS`` (decoder).
* A reset of the encoder alone leaves the decoder with a short frame. The
  decoder sets ``SHORT_FRAME`` at the next frame start and decodes the new
  frame normally from there.
* A reset of the decoder alone makes it ignore the chunk stream up to the next
  frame start, as above.

Resets of one domain
~~~~~~~~~~~~~~~~~~~~

The tops of this release do not have the link clock domain yet, and this
subsection specifies release 2.0. There ``rst_n`` resets the ``clk`` domain and
``link_rst_n`` the link domain, each asserted asynchronously and released
through the synchronizer of its domain. A reset of both acts as the reset
above, and the link ports stay closed up to the third rising edge of
``link_clk`` after ``link_rst_n`` rises. Each reset must be held low until the
other domain's clock has risen three times, which the clock-crossing wrappers
need (Architecture, Clocks and resets), and at power-up both are asserted
together. No port accepts a transfer while the logic behind it is in reset. A
reset of one domain alone does this:

Encoder:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - port
     - ``rst_n`` alone
     - ``link_rst_n`` alone
   * - ``s_axis_tready``
     - low, as in releases 1.1 and 1.2. After it, beats before a frame start are
       discarded and set ``EXTRA_LINES``
     - unchanged. Frames in flight and frames that start during the reset are
       taken and coded, and their chunks are dropped
   * - ``m_axis_tvalid`` and payload
     - the chunk being sent is finished, then ``tvalid`` stays low until the
       first chunk of a frame that starts after the reset
     - low, a chunk in progress is cut. Afterwards low until the first chunk
       of a frame that starts once the link domain is out of reset
   * - ``m_axis_tready``
     - taken for the chunk being finished
     - ignored
   * - APB4
     - as in releases 1.1 and 1.2, an access waits with ``pready`` low
     - unchanged
   * - ``irq``
     - low, the registers are reset
     - unchanged, and ``LINK_RESET`` can raise it
   * - chunk stream
     - whole chunks, the frame ends early. The decoder sees a short frame at
       the next frame start
     - may end inside a chunk. The decoder sees a short frame at the next
       frame start. Frames whose chunks are dropped set no ``FRAME_DONE`` and
       release their banks

Decoder:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - port
     - ``rst_n`` alone
     - ``link_rst_n`` alone
   * - ``s_axis_tready``
     - the frame in progress is dropped. Beats are taken and discarded up to a
       frame-start beat, which waits with ``tready`` low until the ``clk``
       domain is out of reset and has prepared its bank. Beats discarded after
       the ``clk`` domain is out of reset set ``EXTRA_CHUNKS``
     - low. Afterwards beats up to the next frame start are taken, discarded
       and set ``EXTRA_CHUNKS``
   * - ``m_axis_tvalid`` and payload
     - low, as in releases 1.1 and 1.2
     - the raster output completes the line it is sending with fill beats and
       ``tlast``, if it has sent any beat of it, and sends nothing more of the
       frame
   * - ``m_axis_tready``
     - ignored
     - taken
   * - APB4
     - as in releases 1.1 and 1.2
     - unchanged
   * - ``irq``
     - low, the registers are reset
     - unchanged, and ``LINK_RESET`` can raise it
   * - frames
     - the frame in flight is lost. The next frame decodes normally
     - the frame in flight is abandoned as a short frame, with ``LINK_RESET``
       in place of ``SHORT_FRAME``. It sets no ``FRAME_DONE`` and its bank is
       released. The next frame decodes normally

``LINK_RESET`` is set by a reset of the link domain alone and not by one of
the ``clk`` domain, whose registers it clears.

Requests that meet
------------------

When two requests act on the same register or bank in one cycle, the outcome
is fixed:

=====================================  =======================================
requests in the same cycle             outcome
=====================================  =======================================
APB write to a shadowed register and   the frame takes the staging value from
the frame-start beat moving            before the write, and the write reaches
                                       the next frame
APB write to ``CTRL.UPDATE_HOLD`` and  the frame uses the old ``UPDATE_HOLD``
the frame-start beat moving
W1C write and a new event on the same  the event wins and the bit stays set
``STATUS``, ``SLICE_ERR`` or
``CRC_ERR`` bit
W1C write of one bit and an event on   both act, one bit clears and the other
another bit                            sets
read of ``STATUS``, ``IRQ_PENDING``,   the read returns the old value
``SLICE_ERR``, ``CRC_ERR``,
``FRAME_COUNT`` or ``CFG_REFUSAL``
and an event that updates it
frame start and its bank still busy    the frame-start beat is held in the
                                       skid buffer with ``s_axis_tready`` low
                                       until the bank is released, then the
                                       load starts
write to ``IRQ_ENABLE`` and an event   both act, and ``irq`` follows the new
                                       ``IRQ_PENDING`` one cycle later
release 2.0: APB write to a shadowed   as for the frame-start beat moving in
register or ``UPDATE_HOLD`` and the    releases 1.1 and 1.2
decoder's frame-start request
reaching the register block
release 2.0: decoder frame-start       the bank is prepared only after the
request and a frame abort in progress  abort has ended in all engines and
                                       the old bank is released
=====================================  =======================================
