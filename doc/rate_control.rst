Rate control
============

Every slice line costs exactly its budget ``B(L)`` (``bitstream.rst``). The
rate model decides, for each group, its QP, whether it is forced coarse and
how many stuffing bits it carries. Encoder and decoder run the same model on
the same state, so none of these is signalled except the flatness flag. The
model is defined per slice line. Only the drain fraction and the colour
history reach across lines.

Notation
--------

* ``n``: group index within the line, ``0 .. G-1``. Group ``n`` has
  ``p_n`` pixels: 3, except the last group, which has ``W - 3(G-1)``.
* ``bpp_x16``: the rate in 1/16 bit per pixel.
* ``M``: rate model size, ``I``: initial offset (registers).
* ``X``, ``c``, ``f``: worst group content, coarse cost (18) and flush bound,
  from ``bitstream.rst``. With ``CRC_EN = 1`` every ``f`` below reads
  ``f' = f + 32`` (see Chunk CRC).
* ``QP_MAX = 2 x bd - 1``.

Drain
-----

A 4-bit fraction ``fr`` is cleared at the start of every slice row and carried
from group to group and from line to line. Group ``n`` drains::

    t    = p_n x bpp_x16 + fr
    d(n) = t >> 4
    fr   = t & 15

``D(n) = d(0) + ... + d(n)`` is the drain of the line up to group ``n``, and
``D(G-1) = B(L)`` exactly. The largest drain of a group is 54 bits (18 bpp),
and a full group at 8 bpp drains 24 bits.

Fullness
--------

``len(n)`` is the number of bits of group ``n`` in all three substreams,
stuffing included, and ``con(n)`` the same without stuffing. After group
``n``::

    pre  = F(n-1) + con(n) - d(n)
    u(n) = max(0, -pre)            stuffing bits of group n
    F(n) = pre + u(n)              so F(n) >= 0

For ``n < 0`` the state is that of the line start: ``F = I``, ``D = 0`` and
``con = 0``. ``F = I + P - D``, where ``P`` counts every bit the line has
emitted so far.

QP
--

QP of group ``n`` uses the state after group ``n - 2``::

    Frc(n)    = F(n-2) + RAMP_STEP x max(0, n - G + 33)
    region(n) = number of k in 0..14 with Frc(n) >= RC_TH[k]
    act(n)    = ACT_DELTA  if con(n-2) >= ACT_TH, else 0
    flat(n)   = FLAT_DELTA if the flatness flag of group n is set, else 0
    QP(n)     = clamp(QP_BASE + RC_OFS[region(n)] + act(n) - flat(n), 0, QP_MAX)

The ramp term raises the effective fullness over the last 32 groups of a line,
so that QP rises gradually before the line-end bound forces coarse groups.
``RC_OFS`` entries are signed. Software keeps ``RC_TH`` ascending. The region
is defined as a count, so a table that is not ascending still gives a defined
result.

The QP gives the shifts ``q_k`` and the steps of ``bitstream.rst``.

Flatness
--------

The encoder decides the flatness of group ``n + 1`` from its source pixels
while it codes group ``n``, and sends it in group ``n``'s header. Group
``n + 1`` is flat when, for every component, the range (largest minus
smallest) of the coded source samples of its three pixels and of the last
pixel of group ``n`` is at most the threshold::

    thr = PQ_THR[Ymax >> (b_0 - 3)]   when PQ_EN is set
    thr = FLAT_TH                     otherwise

where ``Ymax`` is the largest component-0 sample of those four pixels. The
PQ-aware table has eight entries indexed by luma level, because PQ-coded HDR
text needs a far smaller threshold in the dark than in the highlights. The
flatness of group 0 of a line, of the group after a coarse group, and of a
group ``G`` past the line end is 0.

Forced coarse groups
--------------------

Before group ``n`` is parsed, both sides decide whether it may be coded
freely. Two groups are in flight at that point (``n - 1`` and ``n``), and only
the state after ``n - 2`` is known::

    Xp = 0        if n = 0
         c        if group n-1 is coarse
         X        otherwise
    A  = max(0, F(n-2) + Xp - d(n-1))           with d(-1) = 0
    E  = A + X - d(n)                           bound on F(n) if n is free

    free(n) = (E <= M) and
              (E + c x (G - 1 - n) - (B(L) - D(n)) <= I - f)

A group that is not free is coarse. ``A`` bounds ``F(n-1)``, because stuffing
only ever raises the fullness to zero. The first condition keeps ``F <= M``.
The second says that the line still fits, flush included, if group ``n`` costs
``X`` and every later group is coarse.

Bounds
------

The configuration check at frame start (``interface.rst``) refuses any frame
that breaks one of::

    c x G + f <= Bmin          Bmin = floor(W x bpp_x16 / 16)
    I >= f + c
    M >= I + X
    M <= 32767

With ``W >= 288`` the first always holds: at 8 bpp ``c x G + f <= 18 x 96 +
356 = 2,084 < 2,304``. The others are register constraints.

Claim: ``0 <= F(n) <= M`` after every group, and the line's mux words fit in
``B(L)``.

* ``F >= 0`` by stuffing.
* Invariant ``Inv(n)``: ``max(0, F(n) + c x (G-1-n) - (B(L) - D(n))) <= I - f``.
  At the line start it is ``c x G + f <= B(L)``, given by the first check.
  A free group ``n`` meets it by the second condition of ``free(n)``, because
  ``F(n) <= max(0, E)``. A coarse group ``n`` costs ``c`` (more only through
  stuffing, which stops at ``F = 0``), so ``F(n) <= max(0, F(n-1) + c - d(n))``
  and ``Inv(n-1)`` carries over. The ``max(0, ...)`` side needs ``I >= f + c``.
* At ``n = G-1`` the invariant reads ``F(G-1) <= I - f``, that is
  ``P + f <= B(L)``: the content plus the flush fits the budget.
* ``F(n) <= M``: a free group meets it by the first condition. A full coarse
  group drains at least 24 bits and costs 18, so ``F`` does not rise. The last
  group may be partial, but there ``F(G-1) <= I - f < M``.

The padding of a chunk, ``B(L)`` minus its mux words, is therefore never
negative.

Headroom of the coarse rule and the minimum width
-------------------------------------------------

A full group at 8 bpp drains 24 bits and a coarse group costs 18. Coarse
groups do not change the slack of the second condition, because each one
frees ``d - c`` bits of fullness and takes the same ``d - c`` off the drain
still to come. The slack at the line start is ``B(L) - c x G - f``, and a
group can be free once the slack covers the extra cost ``X - c`` of a free
group over a coarse one (twice that while the group before was free too).
Group 0 is free exactly when ``X + c x (G - 1) + f <= B(L)``.

``MIN_SLICE_WIDTH`` is 288, the smallest multiple of 8 at which group 0 is
free at 8 bpp for every format. We raised it from 192 because at 192 and
8 bpp the slack is 81 bits for RGB 8, less than ``X - c = 137``, so every
group of every line was coarse and the picture was lost whatever the tables.
The widths at which group 0 first becomes free at 8 bpp are:

=========  =====  =====  ===================
format     X      f      first free width
=========  =====  =====  ===================
RGB 8      155    303    224
YCbCr 8    145    303    216
RGB 10     185    326    256
YCbCr 10   175    316    240
RGB 12     215    356    288
YCbCr 12   205    346    272
=========  =====  =====  ===================

We did not lower the headroom of the rule instead. Its terms are the worst
cost of the two groups in flight, which the decoder cannot know before it
parses them, and the flush bound. A worst cost that followed the group's QP
would change the rule on both sides, and at 192 and 8 bpp (RGB 8) it would
let a single group be free only from QP 10 and two groups in a row only at
QP 15, whose error is that of a coarse group.

Free coding is not good coding. The line still has to end ``f + 2 x (X - d)``
bits below where it started, and at 8 bpp this is a large share of a narrow
line's budget. The reference model gave these RGB PSNR figures at 8 bpp with
the default tables on the large build (eight slices, 16 lines) before the
minimum was raised:

==========  ========  ========  ==========
``W``       text      testsrc2  mandelbrot
==========  ========  ========  ==========
192         17.7      13.0      13.1
240         21.7      26.2      15.1
==========  ========  ========  ==========

Every group was coarse at 192. At 240, 28 % of the text groups and 92 % of
the mandelbrot groups were. The quality report of ``make -C dv quality``
gives the figures from 288 up. From 10 bpp up the drain of a group exceeds
``c`` by at least 12 bits, and the narrowest widths code freely. At the
widths of the product (960 and 1280) the slack is thousands of bits at every
rate.

Chunk CRC
---------

With ``CRC_EN = 1`` the last 32 bits of every chunk carry the chunk CRC
(``bitstream.rst``), so the coded data must end at ``B(L) - 32``. We count the
field as part of the line-end flush, ``f' = f + 32``, and use ``f'`` wherever
this note uses ``f``: in the second condition of ``free(n)``, in the bounds
checked at frame start and in the proof above. The drain is unchanged and
still adds up to ``B(L)``. At ``n = G - 1`` the invariant now reads
``P + f + 32 <= B(L)``, so the mux words end at or before ``B(L) - 32`` and the
padding up to the field is never negative. In the RTL the bank's
``flush_bound`` carries ``f'`` to every user. The decoder start rule may use
either value, and uses ``f'`` because it reads the same ``flush_bound``.

The frame-start check adds two conditions with ``CRC_EN = 1``:

* ``X + c x (G - 1) + f' <= Bmin``, so that group 0 of every line is free.
  A failure sets the ``SLICE_WIDTH`` reason. The condition is judged only when
  ``BPP_X16`` is in range, so a rate out of range is still reported alone.
* ``I >= f' + c``, with the ``RATE_MODEL`` reason (``M >= I + X`` and
  ``M <= 32767`` are unchanged).

With ``CRC_EN = 0`` only the release checks apply and ``MIN_SLICE_WIDTH``
stays 288. Without the first condition, RGB 12 at 8 bpp and ``W = 288`` would
pass the release checks while group 0 never fits, so every group of every line
would be coarse. The second keeps the padding non-negative. With
``I = f + 18``, for example, the line-end bound allows mux words that end
26 bits before ``B(L)``, and the field would overwrite their last six bits.

The smallest accepted width with ``CRC_EN = 1`` at 8 bpp is:

=========  =====  =====  ===========  ===========
format     X      f'     large build  small build
=========  =====  =====  ===========  ===========
RGB 8      155    335    288          288
YCbCr 8    145    335    288          288
RGB 10     185    358    288          288
YCbCr 10   175    348    288          288
RGB 12     215    388    296          294
YCbCr 12   205    378    288          288
=========  =====  =====  ===========  ===========

The large build takes widths in steps of 8 and the small build in steps of 2,
which is why RGB 12 differs. Above 8 bpp every format is accepted at 288, RGB
12 from ``BPP_X16 = 129``. The smallest accepted ``I`` is ``f' + 18``, that is
353 for 8-bit sources, 376 and 366 for RGB 10 and YCbCr 10, and 406 and 396
for RGB 12 and YCbCr 12.

The reset values of the registers (RGB 8, 8 bpp, ``W = 288``, ``I = 6144``,
``M = 8192``, ``CRC_EN = 1``) form an accepted configuration on both builds.
The default tables are unchanged. The coded budget of a line is 32 bits
smaller, which at 8 bpp and ``W = 288`` is 1.4 % of it.

Decoder start rule
------------------

The decoder front consumes at most ``P(n-1)`` plus its fill before group
``n``, where the fill is below ``sum_s (Lmax_s + 48)``, and
``P - D = F - I <= M - I``. A decoder engine starts a line once it holds
``min(B(L), need)`` bits of its chunk. The need is ``START_BITS`` when that
register is not zero, and otherwise the release rule
``M - I + f + START_EXTRA``.

Release rule
~~~~~~~~~~~~

With ``START_BITS`` at zero the front never waits on the link as long as the
link delivers the chunk at least as fast as the engine drains it, because
the head start covers the whole excess ``M - I`` of content over drain. With
one slice the link can be slower than the engine (a chunk takes the whole
line time). Software then sets ``START_EXTRA`` to the bits that the link falls
behind while the engine decodes the line, ``max(0, B(L) - W x r)`` rounded
up, where ``r`` is the link's rate in bits per cycle. With ``S`` slices and a
line time of ``T`` cycles, ``r = S x B(L) / T``, so the term is positive only
when ``T / S`` exceeds ``W``. The release rule ignores what the link brings
while the line is decoded, so at a fast link it waits far longer than needed.

START_BITS
~~~~~~~~~~

Software that knows the rate ``r`` at which the link delivers a chunk sets

::

    START_BITS >= Fill + 256 + max over n in 0..G-1 of
                  ( min(n x X, M - I + Dmin(n-1)) - 3 x n x r )

    Fill       = sum_s (Lmax_s + 48)
    Dmin(n-1)  = floor(3 x n x bpp_x16 / 16),  Dmin(-1) = 0

and the front then never waits on the link as long as the link delivers the
chunk at ``r`` or faster. ``r`` is counted in bits per ``clk`` cycle. In release
2.0, whose link side runs on ``link_clk``, software forms it from the link rate
and the clock ratio as Interface gives (Link clock), and the rule holds
with the link clock in its allowed range. The argument:

* Group ``n`` is committed no earlier than ``3 x n`` cycles after the line's
  first commit, because the front takes three cycles a group. Before that
  commit it has taken at most ``Fill + P(n-1)`` bits of the chunk.
* ``P(n-1) <= n x X``, because no group costs more than ``X``, and
  ``P(n-1) <= M - I + D(n-1)``, because ``F <= M``. ``Dmin`` is a lower bound
  of ``D`` for full groups.
* The start rule counts whole beats that have reached the receive buffer. The
  first commit comes at least two cycles after the rule holds, which covers
  the fetch from the receive buffer to the funnels, so by the commit of group
  ``n`` the link has added at least ``3 x n x r - 256`` bits, the beat being
  the granularity of the count. In release 2.0 the rule is decided in the link
  domain, and the crossing delays the line start as much as each later beat
  (Architecture, Decoder start rule with the link clock).

When ``3 x r >= X`` the maximum is at ``n = 0`` and the need is
``Fill + 256`` bits, 562 for 8-bit RGB. When ``r`` is below the drain rate
``bpp_x16 / 16`` the maximum comes at the end of the line and the need
approaches the release rule with ``START_EXTRA``. A need at or above
``B(L)`` is the whole chunk. A value below the need does not corrupt the
picture: the front waits for words, the engine falls behind, and the raster
output holds its line with ``tvalid`` low and sets ``STATUS.UNDERRUN``
(``interface.rst``). A ``START_BITS`` below 288 acts as 288, the six words of a
line's first commit, so that commit never waits on the link.

Default tables
--------------

The reset values of the registers are those of 8-bit RGB at 8 bpp. The
defaults for other formats differ only where the table says.

=================  ============================================================
register           default
=================  ============================================================
``M``              8192
``I``              6144
``RC_TH[0..14]``   512, 1536, 2560, 3584, 4288, 4736, 4992, 5120, 5504, 5632,
                   5792, 6144, 6464, 6848, 7200
``RC_OFS[0..15]``  -8, -6, -4, -4, -4, -2, -2, 0, 0, 2, 3, 3, 3, 5, 5, 8
``QP_BASE``        ``max(0, 2 x bd - 6 - floor(bpp_x16 / 24))``
``ACT_TH``         ``floor(bpp_x16 / 8)`` (two thirds of a group's drain)
``ACT_DELTA``      1
``FLAT_DELTA``     5
``FLAT_TH``        ``2 << (bd - 8)``: 2, 8, 32
``PQ_THR[0..7]``   ``{1, 1, 2, 2, 4, 6, 8, 12} << (bd - 8)``
``PQ_EN``          0
``ICH_SHIFT``      1
``RAMP_STEP``      32
``START_EXTRA``    0
``START_BITS``     0
=================  ============================================================

``QP_BASE`` comes to 5 at 8 bpp on 8-bit sources and 8 at 10 bpp on 10-bit
sources. The regions with a zero offset span 4,992 to 5,504 bits, below ``I -
f - X`` for every format. A line starts at ``I`` in region 12 (offset 3) and
works its fullness down over its first groups, and the steeper offsets above
5,504 bits hold it under the line-end bound, so that the last groups of a
line are seldom forced coarse. The activity term adds one to every group
whose predecessor but one cost at least two thirds of its drain, so cheap
groups, flat or not, keep a finer step. The ramp of 32 bits a group adds up
to 1,024 bits over the last 32 groups.

We tuned these tables on the reference model against the images of the
quality suite at 8 bpp (8 bits) and 10 bpp (10 bits) on both builds, and
checked them on the same kinds of image at 48 lines with other seeds. The
previous tables settled mandelbrot above the line-end bound at 8 bpp on the
large build, so up to 60 of the last groups of a line were forced coarse
(9.6 % of all its groups).

Indexed colour history threshold
--------------------------------

The encoder may choose an entry for a pixel only when every component is
within ``thr_k = (1 << q_k) >> ICH_SHIFT`` of the source, with ``q_k`` the
shifts of the group's QP. ``ICH_SHIFT`` runs from 0 to 3, so the threshold
never exceeds the step. At QP 0 only exact matches qualify unless
``ICH_SHIFT`` is 0, where a difference of one is allowed.

Encoder mode decision
---------------------

The decision is the encoder's own, but the reference model follows it exactly
so that chunks can be compared word for word. For a free group ``n``:

1. ICH is feasible when ``ICH_EN`` is set and every pixel of the group has a
   valid entry within ``thr_k`` of it in every component, in the history that
   group ``n`` addresses. Each pixel takes the matching entry with the least
   sum of absolute component differences, the lowest index on a tie. Its cost
   is 18.
2. The DPCM estimate applies the DPCM predictor of ``bitstream.rst`` with
   source pixels in place of reconstructed pixels of the current line
   (``prev`` stays the reconstructed previous line), quantizes the residuals
   with the shifts of ``QPe = QP(n-1)`` (``QP(0)`` for group 0; the rate
   model's ``QP(n-1)`` also when group ``n - 1`` was coarse), and costs
   ``2 + sum_k 3 x size_k``, ``size_k`` being the size of component ``k``'s
   three quantized residuals.
3. The BP offset is the ``o`` in 1 to 9 with the least sum of absolute
   differences between the group's source pixels and ``bpsrc_o(x)`` over its
   three pixels and three components, the smallest ``o`` on a tie, where
   ``bpsrc_o(x)`` is the BP prediction of ``bitstream.rst`` with ``src`` in
   place of ``rec``. Its estimate is ``7 + sum_k 3 x size_k`` on the same
   terms as DPCM. BP is a candidate only when ``BP_EN`` is set.
4. The mode with the least cost wins, ICH before DPCM before BP on a tie.
