Bitstream
=========

Hisar-DSC uses its own bitstream. It belongs to the family of line-based
display stream codecs (reversible colour transform, median-adaptive
prediction, block prediction, indexed colour history, substreams and a
fullness-driven quantizer) but it is not VESA DSC and is not compatible with
it. This note defines every bit that crosses the link. The rate model that
decides QP, coarse groups and stuffing is in ``rate_control.rst``, and both are
needed to write a decoder.

Pictures, slices and groups
---------------------------

A picture is ``S`` slices wide and ``H`` lines high. Every slice is ``W``
pixels wide, so the picture is ``S x W`` pixels wide. Slices are cut into slice
rows of ``SH`` lines, and ``H`` is a whole number of slice rows. Each slice
line is coded on its own into one chunk.

The limits are those of the build and of the configuration check at frame
start (``interface.rst``):

* ``1 <= S <= NUM_SLICES``.
* ``MIN_SLICE_WIDTH <= W <= MAX_SLICE_WIDTH`` and ``W`` a multiple of
  ``PIXELS_PER_BEAT``. ``MIN_SLICE_WIDTH`` is 288 on both builds (``rate_control.rst``).
  With ``CRC_EN = 1`` some formats need a wider slice, as listed in ``rate_control.rst``.
* ``bpp_x16`` from 128 to 288 (8 to 18 bits per pixel in 1/16 steps).
* ``SH >= 1`` and ``H = k x SH`` with ``k >= 1``.

A group is three horizontally adjacent pixels of one slice line. Line ``l``
of a slice has ``G = ceil(W / 3)`` groups, and group ``n`` holds pixels
``x = 3n, 3n+1, 3n+2``. When ``W`` is not a multiple of three, the last group
is completed by repeating source pixel ``W-1``. These padding pixels are coded,
reconstructed and entered into the colour history like any other pixel, but
the decoder does not output them and neither side writes them to its line
buffer.

Within a slice row, lines are numbered ``l = 0 .. SH-1``. All state of a slice
(previous line, colour history, drain fraction) starts afresh at ``l = 0``.

Sample format and colour transform
----------------------------------

A bus pixel is 36 bits: component 0 in bits ``[11:0]``, component 1 in
``[23:12]`` and component 2 in ``[35:24]``. For RGB these are R, G and B, for
YCbCr they are Y, Cb and Cr. Samples of depth ``bd`` (8, 10 or 12) sit in the
low ``bd`` bits of their field. The encoder ignores the upper bits, and the
decoder drives them to zero.

The coded components are numbered ``k = 0, 1, 2``. Their widths ``b_k`` are:

========  ========  ==========  ==========
format    ``b_0``   ``b_1``     ``b_2``
========  ========  ==========  ==========
RGB       ``bd``    ``bd + 1``  ``bd + 1``
YCbCr     ``bd``    ``bd``      ``bd``
========  ========  ==========  ==========

RGB is coded in YCoCg-R, with the chroma offset by ``2^bd`` so that every coded
sample is an unsigned ``b_k``-bit number::

    Co = R - B
    t  = B + (Co >>> 1)
    Cg = G - t
    Y  = t + (Cg >>> 1)
    c0 = Y,  c1 = Co + 2^bd,  c2 = Cg + 2^bd

``>>>`` is an arithmetic shift (a floor division by two). The inverse is::

    Co = c1 - 2^bd,  Cg = c2 - 2^bd
    t  = c0 - (Cg >>> 1)
    G  = Cg + t
    B  = t - (Co >>> 1)
    R  = B + Co

and each of R, G and B is clamped to ``[0, 2^bd - 1]``, which only acts on
reconstructed values. YCbCr passes through unchanged in both directions.

A coded pixel is held in 38 bits: ``c0`` in ``[11:0]``, ``c1`` in
``[24:12]`` and ``c2`` in ``[37:25]``, each zero-extended. The midpoint of
component ``k`` is ``mid_k = 2^(b_k - 1)`` and its largest value is
``max_k = 2^b_k - 1``.

Prediction
----------

Let ``src(x)`` be the coded source pixel at position ``x`` of the current line
(with the padding rule above), ``rec(x)`` the reconstructed pixel of the
current line and ``prev(x)`` the reconstructed pixel of line ``l - 1`` at
position ``min(x, W-1)``. All rules below act per component.

DPCM prediction uses the median-adaptive predictor::

    MAP(a, b, c) = min(a, b)   if c >= max(a, b)
                   max(a, b)   if c <= min(a, b)
                   a + b - c   otherwise

======================  ==============================================
case                    prediction ``p(x)``
======================  ==============================================
``l = 0``, ``x = 0``    ``mid_k``
``l = 0``, ``x > 0``    ``rec(x-1)`` (left only)
``l > 0``, ``x = 0``    ``MAP(prev(0), prev(0), prev(0)) = prev(0)``
``l > 0``, ``x > 0``    ``MAP(rec(x-1), prev(x), prev(x-1))``
======================  ==============================================

The left and above-left neighbours saturate to the slice's own first column,
so a slice never reads a neighbouring slice.

Block prediction with offset ``o`` (1 to 9) predicts from the reconstructed
current line:

======================  ==============================================
case                    prediction ``p(x)``
======================  ==============================================
``x = 0``, ``l = 0``    ``mid_k``
``x = 0``, ``l > 0``    ``prev(0)``
``x > 0``               ``rec(max(x - o, 0))``
======================  ==============================================

Quantization and reconstruction
-------------------------------

The QP of a group (``rate_control.rst``) gives a shift ``q_k`` per component:

* ``q_0 = min(QP >> 1, b_0 - 1)``
* ``q_1 = min((QP + 1) >> 1, b_1 - 1)`` and ``q_2 = q_1``

so QP moves chroma first and luma second. The step is ``2^q_k``.

For DPCM and BP the residual ``e = src - p`` is quantized by rounding to
nearest, with ties away from zero::

    v = e                                        if q = 0
    v = sign(e) x ((|e| + 2^(q-1)) >> q)         if q > 0

and reconstructed as ``rec = clamp(p + v x 2^q, 0, max_k)``. The error
``|src - rec|`` is at most ``2^(q-1)``, which is within the step.

A quantized residual takes ``size`` bits in two's complement, where the size
of a set of values is 0 when they are all zero, and otherwise the smallest
``s >= 1`` with ``-2^(s-1) <= v <= 2^(s-1) - 1`` for each of them. The largest
size of component ``k`` at shift ``q`` is::

    smax_k(q) = b_k + 1        if q = 0
    smax_k(q) = b_k - q + 2    if q > 0

Coarse groups (below) quantize with ``q_k = b_k - 1`` and clamp ``v`` to
``[-1, 1]``. Their error is below ``2^(b_k - 1)``, the step of the largest QP.

Group modes
-----------

Each group is coded in one of four modes:

* DPCM: median-adaptive prediction, residuals in every substream.
* BP: block prediction with one offset for the group, residuals as DPCM.
* ICH: each pixel is an entry of the indexed colour history, one index per
  pixel, with no residual.
* Coarse: DPCM prediction at the largest shifts with a fixed-length residual.

The encoder chooses among DPCM, BP and ICH and signals its choice. Coarse is
not signalled: both sides derive it from rate-control state before the group
is parsed (``rate_control.rst``, forced coarse groups).

Indexed colour history
~~~~~~~~~~~~~~~~~~~~~~

The history holds 32 entries of coded pixels (38 bits) with a valid flag.
Entry 0 is the most recent. At the start of every slice row all entries are
invalid. After a group is reconstructed, its three pixels are applied in
order ``x = 3n, 3n+1, 3n+2``. Applying pixel ``r``:

* if a valid entry ``j`` equals ``r`` in all three components, entries
  ``0 .. j-1`` move to ``1 .. j`` and ``r`` is written to entry 0;
* otherwise entries ``0 .. 30`` move to ``1 .. 31`` (entry 31 is lost) and
  ``r`` is written to entry 0, valid.

Valid entries therefore stay distinct. Every group of every mode, coarse
groups and padding pixels included, is applied.

Groups are counted across line ends within a slice row. The indices of group
``n`` address the history after the pixels of group ``n - 3`` have been
applied, with the updates of groups ``n - 2`` and ``n - 1`` pending. This holds
at a line start too: group 0 of line ``l`` addresses the history after the
third-last group of line ``l - 1``, however long either side idled between the
lines. For the first three groups of a slice row the history is empty, so ICH
mode cannot be chosen there.

In ICH mode pixel ``i`` of the group reconstructs as the addressed entry. An
index to an invalid entry is a slice error.

Substreams and group syntax
---------------------------

The coded data of a slice line is three bit sequences, the substreams. Each
group appends exactly one syntax element to each substream, so every mode puts
at least one bit into every substream:

* substream 0: the group header, the element of component 0 (or the index of
  pixel 0 in ICH mode), then the stuffing share of substream 0;
* substream 1: the element of component 1 (or the index of pixel 1), then its
  stuffing share;
* substream 2: the element of component 2 (or the index of pixel 2), then its
  stuffing share.

Bits are written most significant first. The header is:

=======  ======================  =========================================
mode     header bits             fields
=======  ======================  =========================================
DPCM     ``0 f``                 ``f``: flatness flag of group ``n + 1``
BP       ``1 0 oooo f``          ``oooo``: offset minus one, 0 to 8
ICH      ``1 1 f``               then the 5-bit index of pixel 0
Coarse   none                    no flatness flag is sent
=======  ======================  =========================================

A BP offset field of 9 to 15 is a slice error. The flatness flag of the last
group of a line is written as 0 and ignored by the decoder. Group 0 of every
line, and every group that follows a coarse group, has flatness 0.

Component element (DPCM and BP)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The element of component ``k`` codes the three quantized residuals
``v0, v1, v2`` of the group's pixels with one size ``s`` and a prefix that
gives ``s`` relative to the predicted size ``ps``:

* ``d = s - ps`` and ``z = 2d`` when ``d >= 0``, else ``z = -2d - 1``;
* the prefix is ``z`` one bits followed by one zero bit;
* then ``v0``, ``v1`` and ``v2`` follow, ``s`` bits each in two's complement.

The decoder counts the leading ones, recovers ``d`` and ``s = ps + d``, and
flags a slice error if ``s < 0`` or ``s > smax_k(q_k)``.

The predicted size is held per component as the size ``sl`` and shift ``ql``
of the last DPCM or BP group of the line:

* ``ps = clamp(sl + ql - q_k, 0, smax_k(q_k))``, with ``q_k`` the current
  group's shift;
* at each line start ``sl = 0`` and ``ql = 0``;
* DPCM and BP groups set ``sl = s`` and ``ql = q_k``. ICH and coarse groups
  leave them unchanged.

ICH element
~~~~~~~~~~~

The 5-bit index of pixel ``i`` is the whole element of substream ``i`` (after
the header in substream 0).

Coarse element
~~~~~~~~~~~~~~

The element of component ``k`` is ``v0 v1 v2`` in two bits each, two's
complement, from ``{-1, 0, 1}``. The code ``10`` is a slice error. Every coarse
element is 6 bits, and a coarse group costs ``c = 18`` bits before stuffing.

Stuffing
~~~~~~~~

When a group would leave the fullness below zero, it carries ``u`` stuffing
bits (``rate_control.rst``). They are zero bits, split as
``u_1 = u_2 = floor(u / 3)`` and ``u_0 = u - 2 x floor(u / 3)``, and each
share is appended to the group's element in its substream. The decoder
computes ``u`` after parsing the group's content and skips the shares. It does
not check their value.

Element lengths
~~~~~~~~~~~~~~~

The content length of an element is its length without stuffing. With ``pl``
the prefix length ``z + 1``:

======  ==========================  ================  ================
mode    substream 0                 substream 1       substream 2
======  ==========================  ================  ================
DPCM    ``2 + pl_0 + 3 s_0``        ``pl_1 + 3 s_1``  ``pl_2 + 3 s_2``
BP      ``7 + pl_0 + 3 s_0``        ``pl_1 + 3 s_1``  ``pl_2 + 3 s_2``
ICH     8                           5                 5
Coarse  6                           6                 6
======  ==========================  ================  ================

The shortest element is one bit (a zero prefix with ``s = 0`` in substream 1
or 2). The longest content of component ``k`` is ``5 x (b_k + 1) + 1`` bits (a
prefix of ``2 smax + 1`` bits with ``s = smax`` at ``q = 0``), and substream 0
adds at most a 7-bit header. An element with stuffing is never longer than the
drain of one group, which is at most 54 bits. The longest element of
substream ``s`` is therefore:

* ``Lmax_0 = max(54, 7 + 5 x (b_0 + 1) + 1)``
* ``Lmax_k = max(54, 5 x (b_k + 1) + 1)`` for ``k = 1, 2``

=========  ===========  ===========  ===========  ===========
format     ``Lmax_0``   ``Lmax_1``   ``Lmax_2``   ``f``
=========  ===========  ===========  ===========  ===========
RGB 8      54           54           54           303
RGB 10     63           61           61           326
RGB 12     73           71           71           356
YCbCr 8    54           54           54           303
YCbCr 10   63           56           56           316
YCbCr 12   73           66           66           346
=========  ===========  ===========  ===========  ===========

``f = (Lmax_0 + 47) + (Lmax_1 + 47) + (Lmax_2 + 47)`` bounds the line-end
flush below. The worst group content is
``X = 7 + sum_k (5 x (b_k + 1) + 1)``: 155 for RGB 8, 185 for RGB 10, 215 for
RGB 12, 145, 175 and 205 for YCbCr 8, 10 and 12.

Mux words
---------

The substreams are interleaved in 48-bit mux words, in the order in which a
decoder with one funnel shifter per substream requests them. The request
order is defined by this model, which both sides run:

* each substream ``s`` has a fill count ``fill_s``, zero at the line start;
* before group ``n`` is parsed, for ``s = 0, 1, 2`` in that order, while
  ``fill_s < Lmax_s``, one word of substream ``s`` is requested and
  ``fill_s`` grows by 48;
* after group ``n`` is parsed, ``fill_s`` shrinks by the length of its
  element (stuffing included).

Each request takes the next 48 bits of that substream, most significant first.
Bits past the end of a substream's data are zero. Since ``Lmax_s < 96``, a
group causes at most two requests per substream. At the line start the same
rule gives the initial requests of group 0 (two words each where
``Lmax_s > 48``).

The coded data of a chunk is the requested words in request order. After the
last group no more words are requested. The words therefore hold every bit of
the line, and they exceed the content by less than ``f`` bits, which the rate
model keeps inside the budget.

Encoder delay and balance FIFOs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A word requested before group ``g`` can hold bits of groups up to
``g + Lmax_s + 46``, because every element is at least one bit long. The
encoder runs the request model ``SSM_DELAY = 120`` groups behind its coders
(the largest ``Lmax_s + 47`` over all formats is 120), so every bit of a word
exists when the word is formed. Within a line, no word is requested before its
bits exist except at the line end, where the missing bits are the zeros past
the end of the substream. At the line end the model runs on through the
remaining groups without waiting for the coders.

Each substream's coded bits wait in a balance FIFO between the coder and the
model. The coders stall once ``SSM_DELAY + 3`` groups are queued behind the
model, so at most ``SSM_DELAY + 4`` elements are queued, counting the one
already in the coders when the stall is raised. The model pops every word of a
group before it steps the group, so the FIFO holds only bits of queued
elements and the zero fill of at most two line ends, ``124 x Lmax_s + 94``
bits, which is 9,146 bits for ``Lmax = 73`` against the FIFO's 9,216.

Chunks
------

Line ``L`` of a slice row (``L = l``) has the budget::

    B(L) = floor((L + 1) x W x bpp_x16 / 16) - floor(L x W x bpp_x16 / 16)

bits. It is ``W x bpp_x16 / 16`` when ``W x bpp_x16`` is a multiple of 16, and
otherwise alternates so that no fraction is lost over any number of lines.
Every slice line is exactly one chunk of ``B(L)`` bits: the mux words of that
line and nothing else, then zero bits up to ``B(L)``. With ``CRC_EN = 1`` the
zero bits stop at ``B(L) - 32`` and the last 32 bits carry the chunk CRC. No
bit of one line is carried into another line's chunk.

Chunk bit ``i`` (bit 0 first) is carried in beat ``i >> 8`` of the chunk, in
byte lane ``(i & 255) >> 3`` at bit ``7 - (i & 7)`` of that byte, that is at
``tdata[8 x ((i & 255) >> 3) + 7 - (i & 7)]``. Every chunk starts on a new
beat. It occupies ``ceil(B(L) / 256)`` beats, the last of which carries
``tlast``, with ``tkeep`` set for byte lanes ``0 .. ceil(B(L) / 8) - 1 - 32 x
(beats - 1)`` and clear above. Bits between ``B(L)`` and the end of the last
kept byte are zero, and the data of byte lanes with ``tkeep`` clear is zero.
``tkeep`` is all ones on every other beat.

Chunks are sent line by line over the picture, and within a line from slice 0
to slice ``S - 1``. ``tuser[0]`` is set on the first beat of the first chunk of
a frame and clear on every other beat.

Chunk CRC
---------

``CRC_EN`` (``FORMAT[6]``, reset 1) is part of the shadowed configuration of
both blocks, so it changes only at a frame start and both sides must hold the
same value. With ``CRC_EN = 0`` the bitstream is that of release 1.0, bit for
bit. With ``CRC_EN = 1`` every chunk carries a 32-bit CRC ``r`` in its last 32
bits, so that a corrupted, lost, repeated or misrouted chunk is a slice error
even when its data still parses.

Field
  Chunk bits ``B(L) - 32 .. B(L) - 1``. Chunk bit ``B(L) - 32 + j`` carries
  ``r[31 - j]``, most significant bit first like every other field. The field
  lies in the chunk's last beat, or in its last two beats when ``B(L) mod 256``
  is between 1 and 31. The coded data ends at ``B(L) - 32`` and the padding
  runs up to there (``rate_control.rst``).

Message
  The chunk's ``ceil(B(L) / 256)`` whole beats in order, each as its 256
  ``tdata`` bits, with every chunk bit ``i >= B(L) - 32`` taken as zero. This
  covers the field itself, the bits past ``B(L)`` and the byte lanes with
  ``tkeep`` clear. Both sides can therefore step the CRC over whole beats.

Polynomial and bit order
  CRC-32C (Castagnoli, ``0x1EDC6F41``) in its reflected form. Each beat is
  taken from ``tdata[0]`` up, which is byte lane 0 first and each byte least
  significant bit first.

Seed and final XOR
  ``seed = 16 x y + s``, where ``y`` is the line's index within the frame
  (``0 .. H - 1``, counted over slice rows) and ``s`` the slice index. The
  register starts at the complement of the seed and the result is
  complemented. A chunk placed on the wrong slice or line therefore fails.

In software::

    crc = ~seed                                  (32 bits)
    for each beat of the chunk, in order:
        for bit_index = 0 .. 255:
            d = tdata[bit_index]                 (0 for chunk bits >= B(L) - 32)
            if ((crc ^ d) & 1) crc = (crc >> 1) ^ 0x82F63B78
            else               crc = crc >> 1
    r = ~crc

With ``seed = 0`` this is the standard CRC-32C of the beats' bytes in lane
order, whose check value over the ASCII bytes ``123456789`` is
``0xE3069283``. As a chunk-level example, take ``B(L) = 2304`` (nine beats),
line ``y = 1`` and slice ``s = 2`` (seed 18), with chunk byte ``k`` (chunk
bits ``8k .. 8k + 7``) equal to ``k`` for ``k = 0 .. 283``. The message is
those 284 bytes followed by four zero bytes, and ``r = 0xE298E6E4``, so chunk
bytes 284 to 287 are ``E2 98 E6 E4``.

The decoder steps the same CRC over the beats it accepts and compares it with
the field at the chunk's last beat. A mismatch is a slice error (see below).
A chunk whose ``tlast`` or ``tkeep`` disagrees with ``B(L)`` is not checked,
and neither is a chunk cut short by a frame start.

Edge rules in one place
-----------------------

* First line of a slice row: DPCM predicts from the left only, and from the
  midpoint at ``x = 0``. BP predicts the midpoint at ``x = 0``.
* First group of any line: ``x = 0`` predicts from ``prev(0)`` (or the
  midpoint on the first line). The predicted sizes start at zero, the fullness
  at the initial offset and the mux-word fills at zero.
* Left edge: no prediction reads a pixel left of ``x = 0``. BP saturates the
  source position at 0, MAP uses ``prev(0)`` for the above-left neighbour at
  ``x = 0``.
* Right edge: ``prev(x)`` saturates at ``W - 1``, which only the padding pixels
  reach.
* Partial last group: padding pixels repeat source pixel ``W - 1``, are coded
  and applied to the history, and are not output.

Slice errors
------------

A decoder that meets any of these in a slice flags a slice error:

* a size outside ``0 .. smax_k``, a BP offset field of 9 to 15, or a coarse
  code ``10``;
* an ICH index to an invalid entry;
* a word request any bit of which lies past the end of the chunk's coded
  data, that is past ``B(L)`` (``B(L) - 32`` with ``CRC_EN = 1``) or past the
  bits that the chunk actually carried;
* a one bit in the padding of a chunk, that is behind the last element of a
  substream (its stuffing share included) within that substream's words, or
  between the line's last word and the end of the coded data (``B(L)``, or
  ``B(L) - 32`` with ``CRC_EN = 1``). The CRC field is never taken for
  padding. The failing group is the line's last group;
* a chunk whose ``tlast`` or ``tkeep`` disagrees with ``B(L)``. This is seen
  at the first beat that disagrees, which may be the chunk's last beat and
  may come after the line's decoding has started, so the failing group is the
  first group of the slice's next line, and the damaged line itself is decoded from
  the beats as the chunk demux placed them. Byte lanes whose ``tkeep`` bit is
  clear are decoded as they arrived. A damaged chunk in the last line
  of a slice row, the frame's last line included, has no next line in its row
  to fail. It is flagged without fill, and the next slice row decodes normally;
* with ``CRC_EN = 1``, a chunk whose CRC does not match its field. It is
  handled exactly as a chunk whose ``tlast`` or ``tkeep`` disagrees with
  ``B(L)``, because the check completes only at the chunk's last beat. A syntax
  error found while the chunk is decoded is handled as above, and the CRC
  failure is reported as well.

The groups decoded before the failing group keep their pixels. From the
failing group to the end of the slice row the slice outputs the fill value
(zero samples) while still consuming its chunks, and it decodes normally
again from the next slice row. Other slices are not affected.
