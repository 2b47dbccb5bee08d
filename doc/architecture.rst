Architecture
============

Hisar-DSC is two blocks, the encoder ``hsr_enc`` and the decoder ``hsr_dec``,
joined by a constant-rate link that only the testbench models. The encoder
cuts every raster line into up to eight vertical slices and codes each slice
in its own slice engine at one pixel per clock. Every slice line becomes one
chunk of exactly its bit budget, and the chunk packer sends the chunks of a
line in slice order on a 256-bit stream. The decoder hands each chunk to the
matching slice engine, decodes at one pixel per clock per engine and
reassembles raster lines at the full beat rate. The bitstream is defined in
``bitstream.rst`` and the rate model in ``rate_control.rst``.

Builds
------

Both builds come from the same RTL. The top-level parameters select them.

==========================  ===========  ===========
parameter                   large        small
==========================  ===========  ===========
``NUM_SLICES``              8            2
``PIXELS_PER_BEAT``         8            2
``MAX_SLICE_WIDTH``         960          1280
largest line                7680         2560
peak rate at 480 MHz        3.84 Gpx/s   0.96 Gpx/s
product rate                2.654 Gpx/s  786 Mpx/s
==========================  ===========  ===========

The large build serves two 3840 x 3840 eyes at 90 Hz on one link, the small
build one 2560 x 2560 panel at 120 Hz. The file lists ``rtl/hsr_enc.f`` and
``rtl/hsr_dec.f`` hold the sources of each block. The parameter defaults give
the large build, and the small build overrides the three parameters at the
top.

Clocks and resets
-----------------

In releases 1.1 and 1.2 each block has one clock ``clk`` and one active-low
asynchronous reset ``rst_n``, which is released through ``hsr_reset_sync``.
The APB4 port runs on ``clk``, and there is no clock crossing inside either
block.

The tops of this release do not have the link clock domain yet, and the rest
of this section specifies it for release 2.0. Each block then has a second
clock ``link_clk`` with its own active-low asynchronous reset ``link_rst_n``,
asynchronous to ``clk``. ``link_clk`` runs between half of ``clk`` and
``clk`` (Interface, Link clock) and is timed at 480 MHz like ``clk``.
The link domain holds only the units that keep pace with the chunk stream:

* in the encoder, the rate buffers with their chunk descriptors, the chunk
  packer with its CRC, and ``m_axis``;
* in the decoder, ``s_axis`` with its skid buffer, the chunk demux with its
  CRC and framing checks, and the receive buffers.

Everything else stays on ``clk``, the APB4 port and all registers included.
The bitstream and the meanings of the registers do not change.

Each reset is asserted asynchronously and released through the
``hsr_reset_sync`` of its own domain, and each domain keeps its ports closed
for one more cycle of its clock, as release 1.2 does for ``rst_n``. Signals
pass between the domains only through three wrappers:

* ``hsr_cdc_sync``, a level synchronizer of two flops per bit, for single-bit
  levels and Gray codes;
* ``hsr_cdc_fifo``, an asynchronous FIFO with flop storage, Gray pointers
  through ``hsr_cdc_sync`` and conservative full and empty flags;
* ``hsr_cdc_handshake``, a request and acknowledge crossing for a multi-bit
  value that its source register holds until the acknowledge.

Each half of a FIFO or handshake is reset by the reset of its own domain only,
so its outputs change only at edges of its own clock. A half learns of a reset
of the other side from synchronized levels of the other half. At its next edge
it stops offering and accepting transfers and drops what its output register
holds, and once the other half is idle it clears the pointers or toggles that
the other half reads. Both halves then start again after a four-phase request
and answer between them. A reset drops the request and the answer of its own
half, and the exchange then starts over, so neither half starts on an answer
given before the other half's last reset. Nothing written or taken before a
reset of either side crosses after that. In the few cycles before a half sees
the other side's reset, it may still read entries written before the reset, and
entries it accepts in those cycles are lost. Each ``*_peer_in_reset`` is high
from a reset of either side until both halves have agreed.

Each reset must be held until the other clock has risen three times
(``SYNC_STAGES + 1``). By then the other half has seen a dropped request or
answer, so no answer to a request from before the reset can be taken for the
next one. At power-up both resets must also be asserted together and held until
each clock has risen three times. Every control flop of the wrappers then holds
a known value before either half leaves reset: the agreement's flops are reset,
its synchronizers without reset follow flops that are, and a half in reset
clears its pointers or toggles as soon as it sees that the other half is idle.

``hsr_cdc_fifo`` holds ``DEPTH`` entries in its storage and one more in its
read register. ``hsr_cdc_handshake`` has these ports:

=====================  =========================================================
port                   meaning
=====================  =========================================================
``src_valid``          a value on ``src_data`` is taken when ``src_valid`` and
                       ``src_ready`` are high
``src_ready``          high while no value is in flight and both halves are out
                       of reset and have agreed
``src_busy``           high while a value is in flight
``src_done``           high for one ``src_clk`` cycle once the destination has
                       taken the value
``dst_valid``          high for one ``dst_clk`` cycle, with the value on
                       ``dst_data``
``*_peer_in_reset``    high from a reset of either side until both halves have
                       agreed
=====================  =========================================================

A value in flight when the source learns of a reset gets no ``src_done``. The
destination delivers it only if it does so before it sees the reset itself.

The constraints bound each path from a Gray register, an agreement level or a
handshake's request, acknowledge or source register to its first synchronizer
flop by one period (2,083 ps), and no logic sits on these paths. The crossings
themselves are listed under Link clock domain below.

Encoder
-------

::

  s_axis --> skid --> splitter --> engine 0 .. S-1 --> chunk packer --> m_axis
                              |
  engine:  input FIFO -> colour fwd -> lookahead -> decision -> loop
           -> substream coders -> balance FIFOs -> mux-word model -> rate buffer
           rate control closes from the loop back to the decision

=========================  ===================================================
unit                       job
=========================  ===================================================
``hsr_enc_splitter``       routes each beat to its slice by position, marks
                           frame and line starts with the bank parity, checks
                           line length and frame start and repairs the stream
input FIFO                 one slice line per engine, a beat in, a pixel out
``hsr_color_fwd``          YCoCg-R, or pass-through for YCbCr
lookahead and decision     group assembly, flatness of the next group, BP
                           offset ranking, cost estimates, ICH match, choice
prediction loop            predictor select, quantize, reconstruct, clamp
``hsr_linebuf``            previous reconstructed line, 38-bit pixels
ICH                        32 entries in flops, move-to-front, lookup
``hsr_rate_ctrl``          drain, fullness, region, QP, stuffing, coarse rule
substream coders           prefix and suffix packing into 16-bit containers
balance FIFOs              three per engine, on the RAM wrappers
mux-word model             the decoder's request order, ``SSM_DELAY`` groups
                           behind, with a fast line-end flush
rate buffer                8 KB per engine, mux words gathered to 256 bits,
                           each chunk padded to ``B(L)``
``hsr_chunk_packer``       sends the chunks of a line in slice order and
                           writes the chunk CRC
``hsr_regs``               APB4, staging and banked configuration, status
=========================  ===================================================

The engine decides one group every three cycles. Group ``n`` is decided in
one cycle with ``QP(n)`` and its coarse flag, and its three pixels then pass
the prediction loop in the next three cycles while group ``n + 1`` is being
decided. Work that needs neither the left neighbour nor ``QP(n)`` is done
ahead in the lookahead: flatness, the BP ranking and the cost estimates use
source pixels and the previous QP. The ICH match gives every pixel and entry
its distortion and the lowest QP at which the entry qualifies before ``QP(n)``
arrives, so ICH feasibility costs the decision one compare per entry and an
OR over the entries of each pixel.

One match unit of 32 entries serves the three pixels of a group, one pixel a
cycle, in the three cycles before the decision. It reads a copy of the history
(``hsr_enc_ich``), so that the history can take the pixels that leave the
loop meanwhile. Group ``n`` copies the history after group ``n - 3`` once group
``n - 2`` is decided, the copy of group ``n - 1`` is being read for the last
time and every released pixel has been applied. The copy releases the pixels
of group ``n - 2``, and the history applies a released pixel from its queue in
the cycle after its push at the earliest. The copy takes the next state of the
entries, so a pixel applied in the copy cycle is in it. The pixel being matched
is held in two registers that load together, each read by 16 entries, because
one register for all 32 made the start of the match's longest path too slow.
Each difference and the sum of the three distances go through a prefix adder,
because a ripple of the difference put its sign late on that path.

Before this, three match units of 32 entries matched the three pixels of a
group at once. In ``make synth.hsr_enc.large`` they came to 65,299 cells
(8,350 µm²) of an engine of 159,464, and the encoder to 1,300,578 cells
(242,451 µm², estimate +66 ps). One unit comes to 48,518 cells (6,310 µm²)
of an engine of 147,777.

When the decisions follow every three cycles, group ``n`` copies in the cycle
before the decision of group ``n - 1`` and its pixels are matched in that
decision cycle and the two after it. Group ``n`` is then the lookahead's next
group, and its head once group ``n - 1`` is decided. The results of the first
pixel replace those of group ``n - 1``, so they wait for its decision, which
may fall in the same cycle. A group that arrives late, such as the first group
of a line after blanking, holds back the next copy and with it the release of
the group two places before, whose pixels wait in the history's queue of eight.
The first group of a slice row copies only once it is decided, which clears the
history, so every copy of the row follows the clear. The first three groups of
a row address an empty history and are not matched.

The ICH entries themselves are picked by a 32-way minimum of the distortion
over the entries that qualify at ``QP(n)``, with the lowest index on a tie.
The decision cycle settles the first three rounds: the order of the
distortions inside each group of four entries needs no QP, so its six compares
run beside the qualify compares, and two winners of four then meet in one
compare. The decision registers the key and index of each of the four
remaining candidates, and the cycle after it takes them through two rounds
that carry the candidate's entry with its key. The decided group's copy is
then still in the match register, or in the register that keeps the copy
before it when the next group has copied since. The picked pixels are
registered, and the loop reads them there until the next pick. Pixels 1 and 2
reach the loop with the picked entries in time. Pixel 0 passes the loop in the
pick cycle, so its reconstruction is a placeholder that only pixel 1 could
read, and pixel 1 is an ICH pixel too. Every later reader of it (the previous
line, the BP history and the colour history) takes the picked entry instead.
For this the loop pushes to the colour history one cycle after a pixel leaves
it, as it already writes the previous line, and a pixel that leaves the loop
in the cycle of a slice row's clear is not pushed.

The prediction loop closes on the left neighbour in one cycle for 12-bit
samples (13-bit chroma). The three median outcomes and their residuals are
formed in parallel, the select comes late, and the reconstruction is formed
as the source plus a bounded quantization error instead of a dequantize then
add chain. The above and above-left pixels, the source and the shifts arrive
registered.

The rate-control loop spans six cycles: group ``n - 2``'s last residual is
registered two cycles before group ``n`` is decided. The group size is kept as
a running maximum as pixels leave the loop, the region thresholds are
compared against the group's bit count offset by the fullness already known,
and the QP of each of the 16 regions is formed in advance, so the last step
is a select.

The rate model works through the stages below. Its drain stage runs one group
ahead of the decisions and starts two cycles after the line start, once the
line budget and the line terms summed from it have settled. The two conditions
of ``free(n)`` (``rate_control.rst``) each bound ``F(n - 2)``, and the drain
stage forms both limits, their order and their signs, so the threshold stage
only selects. Group 1 is ready five cycles after the line start, which is the
earliest that the three-cycle cadence of the decisions asks for it in the
encoder and the decoder.

==================  ==========================================================
stage               work
==================  ==========================================================
line start          ``B(L)``, ``d(0)`` and the fraction after group 0
line terms          ``B(L)`` plus the registered configuration sums
drain               ``d(n)``, ``D(n - 1)``, ``c (G - 1 - n)`` and the ramp,
                    both limits on ``F(n - 2)``, their order and signs
threshold           limit select, region thresholds less the ramp
region and coarse   region count, QP select, free compare
report              fullness and stuffing from the group's content
==================  ==========================================================

Input repair
~~~~~~~~~~~~

The splitter keeps its own count of beats, slices and lines, so every slice
FIFO receives whole slice lines whatever the input does (``interface.rst``,
Stream errors). A line that ends early is completed by fill beats, copies of
the last pixel sent, which the splitter pushes one per cycle while the next
beat waits in the input skid buffer. Beats that the count does not place are
discarded.

An early frame start can end a frame after any line, but the chunk packer
counts lines against ``FRAME_HEIGHT``. The splitter therefore reports a cut
frame to the packer with one pulse, ``frame_cut``, carrying the bank and the
number of lines sent. The pulse comes after the frame's last line has left the
splitter and usually after the packer has sent that line's chunks, so the
packer compares the report with the lines it has started and closes the frame
once its last beat has left. Closing sets ``FRAME_DONE`` and releases the bank
without a further beat, and no chunk starts while a close is pending. The next
frame's first chunk is at least a frame-start handshake and an engine latency
behind the pulse, so the wait costs nothing.

Decoder
-------

::

  s_axis --> skid --> chunk demux --> engine 0 .. S-1 --> raster out --> output stage --> m_axis
  engine:  receive buffer -> funnel shifters and substream decoders
           -> parsed-group FIFO -> loop (line buffer, ICH) -> colour inv
           -> output buffer

=========================  ===================================================
unit                       job
=========================  ===================================================
``hsr_chunk_demux``        gives each chunk to its slice by order, checks
                           ``tlast``, ``tkeep``, the frame start and the
                           chunk CRC
receive buffer             8 KB per engine in two banks (even and odd beats)
decoder front              three funnel shifters and substream decoders in
                           parallel, one group per three cycles, the rate
                           model for QP, coarse and stuffing
decoder back               dequantize, predict, reconstruct and clamp in the
                           one-cycle loop, ICH, line buffer
``hsr_color_inv``          YCoCg-R inverse or pass-through
output buffer              one slice line per engine
``hsr_raster_out``         reads the slices in order at ``PIXELS_PER_BEAT``
                           pixels per beat
``hsr_regs``               as the encoder, with per-slice error status
=========================  ===================================================

The front needs ``QP(n)`` and the coarse flag before it can parse group
``n``, so the rate model sits with the front. It parses ahead of the back into
a parsed-group FIFO. A line starts once the start rule of
``rate_control.rst`` holds, and from then on the front does not wait on the
link.

Decoder front
~~~~~~~~~~~~~

The front handles one group in three states, and every mode takes the same
three:

=============  ==================================================================
state          work
=============  ==================================================================
commit         the rate model's decision of group ``n`` (QP, coarse) is taken,
               the stuffing share of group ``n - 1`` is dropped and the funnels
               take the words that the registered requests ask for (up to six)
parse          the three substream decoders read the element heads (prefix,
               header, size, length) from the top 40 bits of each funnel
report         the content is dropped from the funnels, the content length goes
               to the rate model, which returns the stuffing ``u``, the
               requests of the next commit and their word count are
               registered, and the suffixes are cut out of the funnel heads
=============  ==================================================================

The record of group ``n`` is pushed in the cycle after its report, which is
the commit of group ``n + 1``. We checked each resource that could lengthen
the sequence:

* Rate model: the decision of group ``n + 1`` needs the fullness of group
  ``n - 1``, which was reported two cycles before the commit. The region stage
  runs in the cycle after a decision, so the next decision is ready three
  cycles after the last one.
* Words: a group takes at most six words, two per substream, and the word
  queue holds 16 words and takes a beat (5 1/3 words) a cycle. Three cycles
  bring up to 16 words, more than the six a group can take, at every rate up
  to 18 bpp (54 bits a group).
* Funnels: the request model leaves at least ``Lmax_s`` bits in each funnel
  before the parse, so the longest element at QP 0 (73 bits with its header
  for 12-bit RGB) is parsed in one cycle. A refill leaves at most
  ``Lmax_s + 47`` bits, below the 128 bits of the funnel.
* Stuffing: the share is dropped by the refill of the next commit, in the same
  shift as the new words, so a stuffed group costs no cycle.
* Prefix decode: at QP 0 a prefix is at most ``2 x smax + 1`` bits, 29 for
  the 13-bit chroma of 12-bit RGB and 27 for its luma, which substream 0
  follows with the 7-bit header. Both stay inside the 40 bits that the
  decoders read.

Two paths set the front's clock. In the report the content lengths pass
through the rate model's report to the stuffing ``u`` and on to the word
requests of the funnels. The rate model therefore reads the lengths from flops
of its own, while the funnel shifters, which load each length bit about 130
times, read the record's copy. Behind the rate model no share is formed. Each
request and the padding test compare ``u`` itself with bounds formed from the
fill before it arrives, because a share ``s`` of ``floor(u / 3)`` is at most
``b`` exactly when ``u <= 3b + 2``, and the share ``u - 2 floor(u / 3)`` of
substream 0 is at most ``b`` exactly when ``u <= 3b - 2`` or ``u = 3b``. The
fill terms of the bounds are registered in the parse cycle, so that only
``3c`` for the content length ``c`` is formed in the report, and ``u`` meets
the bounds decoded into two one-hot halves. The report registers the three
requests, their sum and the first word of substream 2, so that the commit
decides from flops and the word select of substream 2 does not wait on an
adder. A refill leaves at least ``Lmax_s`` bits in its funnel, so the commit
itself registers no request. In the commit the test for words past ``B(L)`` is
taken from flops that hold it for every word count, set in the cycle before,
so the commit only picks one by the registered word count. The word and line
counts change at least a cycle before any commit, so the flops always hold the
test of the current counts.

The line boundary normally takes no cycle of its own. The commit of a line's
last group releases its chunk in the receive buffer and takes the first beat
of the next chunk in the same cycle. The receive buffer reads that beat ahead
into a register in a cycle where its bank is idle, so no RAM enable waits on
the commit. It also decides the start rule and the complete flag of its head
chunk a cycle ahead, in flops. That commit waits until the whole chunk has
arrived, because the padding check reads the position of the chunk's last one
bit, which the receive buffer records as the beats are accepted. A wrong
``tlast`` or ``tkeep`` that the chunk demux finds on a beat is recorded with
the chunk in the same way, a cycle after the beat enters the receive buffer.
The last commit of such a
chunk puts the rest of the slice row in error, which the next slice row
clears. The bits
behind the last element in each funnel are checked in the report of the last
group. In the parse cycle of the last group the front
tests the start rule on the next chunk and starts the rate model's line, whose
first decision is ready two cycles later. The report cycle of the last group
also empties the funnels, and the next cycle is the first commit of the new
line. Its words come from the two beats read in the release and parse cycles.

The boundary costs one cycle when the next chunk's first beat has not reached
the prefetch register by the release. The prefetch read is issued two cycles
after the beat is written at the earliest, and later while the bank is busy,
so a beat written just before the release is missed. The release then takes
no beat, the first beat is read in the parse cycle and the second in the
report, and the first commit of the new line finds five of its six words and
waits a cycle. We count this cycle as a wait on the link, because the chunk
met its start rule only just in time. It occurs, for example, when a frame
follows the previous one at once.

=========================================  =====================  ==========
sequence                                   states                 cycles
=========================================  =====================  ==========
group inside a line                        commit, parse, report  3
last group, next chunk meets the start     commit, parse, report  3
rule in the parse cycle, first beat
prefetched
last group, as above, first beat not       commit, parse,         4
prefetched                                 report, one wait in
                                           the first commit
last group, start rule met later           idle (until the rule   3 + wait
                                           holds), load           + 2
group of a slice row in error              error                  1
=========================================  =====================  ==========

A bound checker asserts the result. Two parsed records leave the front at
most three cycles apart unless the front waited for the next chunk or its
start rule, for words after the line start, for a first beat that was not
prefetched, or for room in the group FIFO, or the slice row is in error. A
wait in the cycle in which a record leaves counts for the next record.

In the back the pixel position sets the padding test (``x >= W``) and the left
edge (``x = 0``). Both are registered from the next position, because the
issue, the line end, the colour history's clear at a row start and the
neighbour select all follow them in the same cycle.

Raster output of line ``L`` starts once every slice ``s`` has written at least
``W - (s + 1) x W / PIXELS_PER_BEAT + 1`` pixels of it. The first read comes a
cycle after the check, and a word counts as written in the cycle after its last
pixel. An engine that writes one pixel per clock from the check on then has
every word of the line written at least a cycle before the output reads it,
the last word being the tightest, because the output reads its slice later and
faster. The line therefore runs without a gap as long as no engine stalls.
Without backpressure on ``m_axis``, an engine stalls only when its front waits
on the link, which the start rule of ``rate_control.rst`` rules out at the rate
that software set it for. A slower link leaves gaps inside the line
(``interface.rst``, Output underrun).

Frame abort
~~~~~~~~~~~

A short frame (``interface.rst``, Stream errors) is abandoned through one
internal pulse, ``frame_abort``, raised by the chunk demux in the cycle after
it sees the early frame-start beat. If beats ahead of it still wait in the
demux's input FIFO for room in their receive buffers, the pulse waits as well,
so the abort finds them in the buffers.

Only the frame in the demux is abandoned. A frame before it has all its chunks
in the decoder and may still be decoded or leaving the raster output, and it
comes out whole and sets ``FRAME_DONE``. The two frames hold different banks,
and every chunk, group record, pixel and line start carries the bank parity of
its frame, so the abort carries the parity of the frame to drop. Frames pass
each unit in order, so that frame's items are always the newest in every
queue. Within two cycles:

* a receive buffer drops the chunks from the frame's first one on, which it
  records as that chunk arrives, and is emptied as at reset if the frame's
  chunk is its head or it holds none;
* a front whose last line taken belongs to the frame returns to its state at
  reset and drops the frame's records from its group FIFO, but still pushes
  the last group of an older line parsed while the frame's line started;
* a front on an older line goes on, and takes no line from a dropped chunk;
* a back end drops the frame's groups and, if its pipeline holds the frame,
  returns to its state at reset, and then reloads its output credit from the
  output buffer's level after the drop;
* an output buffer drops the pixels and line starts from the frame's first
  pixel on, or is emptied if the raster output has taken the frame's first
  line.

If the frame has reached the raster output (a line of it set up, waiting or
sending), the raster output completes the line it is sending with fill beats
(zero samples, ``tlast`` on the last), or sends nothing if no beat of the line
has left, and drops every later beat. Otherwise it goes on with the older
frame. It then releases the abandoned frame's bank alone and raises
``abort_done`` for one cycle. A beat already offered on ``m_axis`` counts as
sent, because the stream may not withdraw it.

The demux holds the new frame-start beat until ``abort_done``, so no unit sees
a beat of the new frame before it has dropped the old one. The new frame takes
the bank of the frame before the abandoned one, and waits for it to leave as
any frame does. The register block is not reset, and ``SHORT_FRAME`` is set
by the demux's pulse.

Shared units
------------

``hsr_rate_ctrl``, ``hsr_linebuf``, ``hsr_crc_step``, the RAM wrappers, the
register block, the configuration banks and the skid buffer ``hsr_skid`` are
the same modules on both sides. The decoder's colour history ``hsr_ich``
applies the pixels of group ``n - 2`` at the start of group ``n``, which its
one-cycle lookup allows. The encoder's ``hsr_enc_ich`` holds the same entries
under the release rule above.

Every output port comes from a register. ``hsr_skid`` gives both blocks'
``s_axis_tready`` from its register and passes an accepted beat on in the same
cycle, or holds it in its one skid register. With ``OUT_REG`` set it also
drives its outputs from registers, which the decoder uses as the output stage
of its pixel stream. The encoder's ``m_axis`` already leaves from the chunk
packer's output register. The APB completer decodes each access in its setup
cycle and drives ``pready``, ``pslverr`` and ``prdata`` from registers
(``interface.rst``, APB access).

Chunk CRC
---------

The CRC of ``bitstream.rst`` is computed at the two ends of the link, where
the chunks already move as 256-bit beats. ``hsr_crc_step`` is the shared
combinational step, the next CRC register from the current one and one beat,
without the complements at either end.

* The chunk packer steps the CRC over each beat it reads from the rate
  buffers, with the chunk bits from ``B(L) - 32`` on masked to zero, and
  writes the field into the chunk's last beat, or into its last two when the
  field straddles a beat boundary. It still sends one beat per cycle with no gap inside or between
  chunks, and ``m_axis`` comes from flops.
* The chunk demux steps the same CRC over the beats it accepts, masked the
  same way, and compares it with the field at the chunk's last beat. Because
  the CRC is linear, the beat's own term, the seed's term on a chunk's first
  beat and the received field are formed as the port accepts the beat and
  travel with it through the input FIFO. Only the 32-bit step of the chained
  register and the compare are left for the cycle in which the receive buffer
  takes the beat. A mismatch therefore marks the chunk damaged on the path
  that a ``tlast`` or ``tkeep`` error already takes, in the same cycle, and
  raises the slice's ``crc_err_set`` pulse. The demux adds no pipeline stage.
  A chunk with a framing error on any beat, and a chunk cut by a frame start,
  are not compared.
* With ``CRC_EN = 1`` the receive buffer masks the bits from ``B(L) - 32`` on
  before it records the chunk's last one bit, and its padding check and its
  check for a word past the end use ``B(L) - 32`` as the chunk's end.
* ``hsr_cfg_derive`` adds 32 to the bank's ``flush_bound`` when ``CRC_EN`` is
  set, and ``hsr_cfg_check`` adds the two frame-start conditions of
  ``rate_control.rst``. Every other user of ``f`` reads ``flush_bound``.

Timing. The step over 256 bits is one level of XOR trees with at most 288
inputs per output bit (256 data bits and 32 register bits), which we expect
under 300 ps at the slow corner. Synthesis keeps the form it is given, and the
bit-serial loop came out as a chain of 256 XOR levels, so ``hsr_crc_step``
writes each output bit as one parity over the inputs it depends on, found at
elaboration from the serial definition. The packer adds one cycle of latency
for it with either value of ``CRC_EN``, and the demux adds no pipeline stage.
Neither block's input-ready or output-valid timing changes, and the
link rate and the chunk sizes on the bus are unchanged.

In the packer the CRC steps over a beat in the cycle it returns from its rate
buffer, and the beat waits one cycle in a field stage, where the field is
written from the register of the field's first beat. When the field straddles,
every bit of the last beat lies in the field, so that beat steps as zeros, a
fixed 32 x 32 map that the field stage applies. The beat before the last
therefore needs no wait for the last one. An output register behind a FIFO of
three beats drives ``m_axis``, loaded straight from the field stage while the
FIFO is empty. The packer's latency grows by one cycle with either value of
``CRC_EN``.

Memories
--------

Every array over 4,096 bits sits behind ``hsr_ram_sp`` (one port) or
``hsr_ram_1r1w`` (one read and one write port). The wrappers tile the array
onto ASAP7 macros and have our own simulation models with the macros' port
behaviour: ``fakeram7`` is single-port with no write mask and
``fakeregfile`` has one read and one write port.

=================  ======  ==================================  ==================
memory             side    logical size per engine (large)     wrapper
=================  ======  ==================================  ==================
input FIFO         enc     120 x 288 (8 pixels a word)         ``hsr_ram_1r1w``
line buffer        both    240 x 152 (4 pixels a word)         ``hsr_ram_sp``
rate buffer        enc     256 x 256 (8 KB)                    ``hsr_ram_sp``
receive buffer     dec     2 x 128 x 256 (8 KB)                ``hsr_ram_sp``
balance FIFOs      enc     3 x 2 x 96 x 49 (a word and a tag)  ``hsr_ram_1r1w``
output buffer      dec     128 x 288 (8 pixels a word)         ``hsr_ram_1r1w``
=================  ======  ==================================  ==================

The wrappers choose the macro shape that needs the fewest bits, counting
8,192 bits of overhead for each macro, so a few large macros win over many
small ones of the same capacity. The receive buffer sets its shape itself:
each bank is four 128x64 macros side by side, which take 1,376 µm² in the
macros' Liberty files against 3,035 µm² for the two 64x256 macros that the
bit count would choose. The small build's FIFOs and buffers hold
1280 pixels in 2-pixel words. In release 2.0 the rate buffer is two banks of
128 x 256 on ``link_clk``, shaped as the receive buffer's (Link clock domain).

The line buffer needs a read and a write every cycle. It is built on a
single-port macro with words of four pixels, read ahead and written behind
through registers, so each port cycle serves either one word read or one word
written. Its read and write streams restart separately: the encoder's
lookahead reads the previous line well before the loop writes the current
one, and carries the pixels it read along with each group, so the old line's
last writes can follow the new line's first reads.

The ICH, the BP history, the lookahead window and the funnel shifters are
flops.

Flow control
------------

* Encoder input is ready while the input skid register is empty, the block is
  out of reset and ``CTRL.ENABLE`` is set. The splitter takes no beat while
  the target slice FIFO is full, while a frame start waits for its bank or
  while a short line is filled. A beat that it does not take waits in the skid
  register, and ``s_axis_tready`` is low from the next cycle until the
  splitter has taken it (``interface.rst``, Port timing). With the link
  draining at the configured rate the FIFOs do not fill during an active line.
* A slice engine advances all its stages on one enable. It stalls only when
  its rate buffer lacks room for the next words, which the rate model rules out
  while the link drains. The mux-word model gives the core its stall one cycle
  ahead, and the core registers it, so the stall's register sits beside the
  core's loads.
* A balance FIFO keeps its four prefetched words in fixed slots with a one-hot
  head, so a pop of the mux-word model moves the head, the counts and the RAM
  read, and never the words.
* The chunk packer keeps strict order and starts chunk ``(L, s)`` only once
  it is complete in the rate buffer and released (Line-end flush).
* The chunk demux passes every beat through a two-entry input FIFO, so that
  the receive buffers write from flops and their ready reaches the demux's
  input only through the FIFO's registered full flag. The FIFO
  fills only after the receive buffer of its oldest beat has refused it, when
  that buffer is full (256 beats, or four chunks when the beat starts a
  chunk). The demux takes a beat unless the FIFO is full or a frame-start
  beat waits for its bank. A beat it does not take waits in the input skid
  buffer, and ``s_axis_tready`` is low until the demux has taken it.
  The receive buffer keeps even and odd beats in two single-port banks. A read
  of the front takes its bank first, and queued beats are written to the free
  bank, two in a cycle without a read, so a read never holds off the input.
  The read-ahead of the next chunk's first beat takes only a bank that has
  neither a read nor a write in that cycle.
  The front stalls when its next word has not arrived. The back stalls when
  the output buffer is full, so output backpressure reaches the input.

Configuration banks
-------------------

Registers are written into a staging copy. When a frame-start beat is
accepted at the port, the staging copy and ``UPDATE_HOLD`` are copied into a
snapshot, because the beat can wait in the input skid buffer while software
writes the next frame's registers. When the splitter or the demux requests the
frame's bank, the snapshot (or, while its ``UPDATE_HOLD`` is set, the previous
frame's settings) is stored into the bank of that frame's parity, and the
frame-start marker carries the parity through the pipeline. Each unit reads
the bank of the frame it works on. A bank stays busy until the last unit that
reads it has finished its frame: the chunk packer in the encoder, the raster
output in the decoder. A refused frame releases its bank at once, and a
decoder restart releases the abandoned frame's bank once no unit reads it.
A frame-start beat whose bank is still busy is held in the input skid buffer
with ready low.

Derived values (groups per line, the product ``W x bpp_x16``, ``X``, ``f``
and ``Lmax``) are computed when a bank is loaded, over a few cycles and
without a divide operator.

Budgets
-------

* Clock: 480 MHz, 2,083 ps at the ASAP7 slow corner. In release 2.0
  ``link_clk`` is timed at the same 480 MHz, and runs between half of ``clk``
  and ``clk``, at least at the link's beat rate (Interface, Link
  clock).
* Line time: the product's 7680-pixel lines at 2.654 Gpx/s give ``T = 1389``
  cycles, of which 960 are active at eight pixels per beat. The small build's
  2560-pixel lines at 786 Mpx/s give ``T = 1562``.
* Throughput: each engine takes one pixel per clock, so a 960-pixel slice
  line takes 960 cycles, the active time of the line. Input ready stays high
  because the FIFO of slice ``s`` holds at most the pixels received but not
  yet coded, at most ``W - W / 8`` = 840 pixels.
* Latency, large build: chunk ``(L, s)`` is complete about
  ``120 s + 960 + P_enc`` cycles after line ``L`` starts, where ``P_enc``
  includes the line-end flush. The link sends the chunks of a line back to back
  at ``T / 8 = 174`` cycles each and starts at slice 0's chunk. Slice 7 of the
  decoder then starts ``7 x 174 + D_dec`` later, and by the raster start rule
  the output of the line starts at about ``960 + 1215 + P_enc + D_dec +
  P_dec`` = 2175 cycles plus pipelines, against two line times (2,778). The
  small build comes to about ``1280 + 781 + P_enc + D_dec + P_dec`` = 2061
  plus pipelines, against 3,124. ``D_dec`` is the start rule's wait, the
  whole beats that hold the need at the link's rate.
* Latency with zero blanking: the line time is the active time, so the sum is
  ``1 + (S - 1) / S`` line times plus ``P_enc``, ``D_dec`` and ``P_dec``,
  1.875 line times of 960 cycles on the large build, and the pipelines must
  fit in the remaining 120 cycles. They do not. ``P_enc`` runs from the
  slice's last pixel to its chunk's release and is set by the line-end flush
  (Line-end flush below), 159 cycles from the last input beat at ``W = 960``.
  In a trace of ``zero_blanking_latency`` on the small build (two 288-pixel
  slices, floor 1.5 line times) ``D_dec`` was 116 cycles, because that link
  brings 20 bits a cycle against a worst group of 155 bits every three
  cycles, and ``P_dec`` with the raster start about 21 cycles. On the large
  build ``START_BITS`` is 562 bits (three beats), which the link brings in 5
  to 12 cycles, against 10 beats for the release rule.
* The link's slots are fixed by the frame's first chunk: the latency tests
  start the link at the exact rate with the frame's first complete chunk, and
  Verification, Link model, starts it with the first chunk beat. A chunk whose
  first beat came later after its line end than the first chunk's would miss
  its slot. The encoder therefore releases every chunk to the packer at a
  fixed deadline after its line's end (Line-end flush below), so every chunk
  has the same flush whatever its content. The deadline is the worst case of
  the line-end run, which steps one group a cycle, so it is no later than
  the flush of a first chunk before the release was added, except by a cycle
  when that chunk's last words left no beat line to write.
* Latency in release 2.0: from the crossing delays and the packer and demux
  stages counted in link cycles, we expect the link domain to add about 25
  ``clk`` cycles to each line at half of ``clk`` (0.02 product line times),
  and the frame-start request and grant about 15 more to a frame's first line.
  This is computed from the stages above, not measured.

Line-end flush
~~~~~~~~~~~~~~

The flush of a chunk runs from the edge at which the last beat of its slice
line moves on ``s_axis`` to the edge at which the chunk's first beat moves on
``m_axis``. The table follows the line's last group through the encoder with
the input at the engine rate (one beat every ``PIXELS_PER_BEAT`` cycles) and
``m_axis_tready`` high. A stage ends at the edge at which the next one
registers the last group, or its last pixel. ``N`` is the number of groups in
the line-end run, ``min(G, SSM_DELAY + 1)``, which is 121 at the product
widths. The sum is the flush of every chunk, and no row depends on the
content or the rate.

========================================================  =========  =========
stage                                                     large      small
========================================================  =========  =========
splitter register                                         1          1
input FIFO read and shift register load                   2          2
rest of the last beat, one pixel a cycle                  7          1
colour transform                                          2          2
lookahead (assembly, flatness, SAD sums, BP offset)       4          4
decision (two estimate cycles and the decision)           3          3
colour history match of the line's first matched group    2          2
last group of ``p`` pixels, ``3 - p``                     0          1
prediction loop                                           3          3
sizes and record                                          2          2
substream coders                                          3          3
length FIFO and balance FIFO write                        1          1
mux-word model line-end run, one group a cycle, ``N``     121        121
rate buffer gather and release                            3          3
chunk packer (start, read, field stage, output register)  4          4
transfer on ``m_axis``                                    1          1
first line's backlog, slice 0 of a frame's first line     7          1
sum, slice 0 of a frame's first line                      166        155
sum, every other chunk                                    159        154
========================================================  =========  =========

* The skid buffer hands the beat to the splitter in the cycle in which it
  moves, and the splitter registers it at that edge. The input FIFO writes it
  at the next edge, then reads it and loads the shift register, which passes
  one pixel a cycle to the colour transform.
* Decisions are at least three cycles apart, and the estimates of a group
  start in the cycle after the decision before it. The line's first group that
  is matched against the colour history (group 0, or group 3 on the first line
  of a slice row) copies the history when it reaches the head and then matches
  one pixel a cycle, so it is decided five cycles after it arrives instead of
  three. The groups behind it arrive every three cycles and keep this lag of
  two cycles to the line's end. A last group of ``p`` pixels arrives ``p``
  cycles after the one before and waits ``3 - p`` more, one cycle at 1280
  pixels and none at 960.
* The last group's element enters the mux-word model's length FIFO behind at
  most ``SSM_DELAY`` groups of its line, because in mid-line the model steps a
  group as soon as ``SSM_DELAY + 1`` are queued, and the line end lets it step
  all ``N`` of them without waiting. A group steps in one cycle with all of its
  word requests, at most two of each substream, so the run takes ``N`` cycles.
* A balance FIFO keeps even and odd words in two RAM banks and holds four
  words in flops. It reads two words a cycle, so its prefetch never falls
  below the two words that a group can take from it. The run therefore never
  waits for words. Its last words were written a few cycles after the line's
  last element, long before the run reaches them.
* The model passes a group's words (up to six, 288 bits) to the rate buffer in
  one cycle. The rate buffer gathers them into beat lines, up to two a cycle
  and a third at the chunk end, and writes one line a cycle to its RAM from a
  queue of four. Over any ``k`` groups a substream takes at most
  ``(k Lmax_s + 47) / 48`` words, because a request leaves its fill below
  ``Lmax_s + 48`` bits. The words of ``k`` cycles thus hold at most
  ``215 k + 141`` bits (12-bit RGB), under a line a cycle, so the queue holds
  at most two lines at the start of a cycle and ``word_ready`` stays high.
  Counted from the last cycle with an empty queue, a chunk end leaves at most
  three lines queued.
* The rate buffer pushes the chunk's descriptor at the chunk end, in the
  cycle after the run. The model releases the chunk ``N + 3`` cycles after its
  last group entered the length FIFO, and the packer sees it in the next
  cycle. The RAM writes a queued line in every cycle that has one, and the
  packer reads only in a cycle without a write, so its first read, two cycles
  after the release, finds the chunk's three lines at most already written.
  The checkers of the model and the rate buffer assert the run's length at the
  line end, the queue at the chunk end and the complete chunk at the release.
* The packer starts the chunk in the cycle after its release, reads the first
  beat, steps the CRC over it into the field stage and loads the output
  register. The beat moves at the next edge. At the engine rate the line's
  previous chunk has long been sent, so the start does not wait.
* The frame-start beat waits in the skid buffer for its bank, and the frame's
  second beat moves one cycle after the splitter takes the first. The engine
  needs ``PIXELS_PER_BEAT`` cycles for a beat and cannot catch up, so slice 0
  stays ``PIXELS_PER_BEAT - 1`` cycles behind for the rest of the frame's
  first line.

When the rate buffer holds the model back (``m_axis_tready`` low for long),
the release waits for the complete chunk, and the flush is longer. The link
model of the throughput tests never holds the packer. The flush tests hold
every chunk to the sum of the table, with the first line's backlog for slice
0 of a frame's first line only. In ``make test`` every chunk of the flush
tests took exactly that sum, 159 cycles (166 with the backlog) on the large
build and 154 (155) on the small.

In release 2.0 the table gains the crossing and the link-side stages, counted
in link cycles (Link clock domain).

Link clock domain
-----------------

The tops of this release do not have the link clock domain yet, and this
section specifies it for release 2.0. The partition and the wrappers are under
Clocks and resets above.

Crossings
~~~~~~~~~

Every signal between the domains passes one of the crossings below. The widths
follow from ``hsr_pkg``, where ``B(L)`` takes ``LINE_BITS_W`` (16) bits, a line
index or height ``HEIGHT_W`` (13), ``SLICES`` ``SLICE_CNT_W`` (4),
``W x bpp_x16`` ``WIDTH_W + BPP_W`` (20) and the start need ``FULL_W + 3``
(19). ``S`` is ``NUM_SLICES``.

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 12 10 36

   * - crossing
     - wrapper
     - bits
     - direction
     - instances
     - carries
   * - chunk beats
     - ``hsr_cdc_fifo``, 8 deep
     - 257
     - clk to link
     - per engine
     - a 256-bit chunk beat, or the chunk record behind the chunk's last beat,
       with one bit that tells them apart
   * - rate buffer room
     - ``hsr_cdc_sync``
     - 9
     - link to clk
     - per engine
     - rate buffer lines freed by the packer, modulo 512, Gray-coded
   * - frame cut
     - ``hsr_cdc_handshake``
     - 14
     - clk to link
     - per block
     - the line count (13) and bank (1) of a frame cut by an early frame start
   * - bank release
     - ``hsr_cdc_handshake``
     - 2
     - link to clk
     - per block
     - one bit per bank whose frame has ended at ``m_axis``, each with its
       ``FRAME_DONE``
   * - chunk lanes
     - two ``hsr_cdc_fifo``, 8 deep
     - 277
     - link to clk
     - per engine
     - a kind (2), 256 data bits and the open fields (19): chunk beats, close
       records and abort records
   * - frame-start request
     - ``hsr_cdc_handshake``
     - 1
     - link to clk
     - per block
     - a frame-start beat waits at the demux
   * - frame grant
     - ``hsr_cdc_handshake``
     - 72
     - clk to link
     - per block
     - the frame's bank parity, its refusal and the bank fields that the link
       side uses
   * - link events
     - ``hsr_cdc_handshake``
     - ``2 + 2S`` (18, 6)
     - link to clk
     - per block
     - ``SHORT_FRAME`` with the frame abort, ``EXTRA_CHUNKS``, and per slice
       the framing errors and CRC failures
   * - input enable
     - ``hsr_cdc_sync``
     - 1
     - clk to link
     - per block
     - ``CTRL.ENABLE`` for the decoder's ``s_axis_tready``

The first four belong to the encoder and the others to the decoder. The
peer-in-reset levels are part of each FIFO and handshake and are not counted
here. The FIFOs hold 16,448 flops of entries in the large encoder
(8 engines x 8 x 257) and 35,456 in the large decoder (8 x 2 x 8 x 277).

The records carry these fields:

.. list-table::
   :header-rows: 1
   :widths: 34 46 10

   * - record
     - field
     - bits
   * - chunk record (encoder, in the data bits)
     - ``B(L)``
     - 16
   * -
     - ``CRC_EN``
     - 1
   * -
     - slice index
     - 4
   * -
     - line index within the frame
     - 13
   * -
     - row first, frame first
     - 2
   * -
     - last slice of the line, last line of the frame
     - 2
   * -
     - bank parity
     - 1
   * - open fields (decoder, beside a chunk's first beat)
     - ``B(L)``
     - 16
   * -
     - row first, frame first
     - 2
   * -
     - bank parity
     - 1
   * - close record (decoder, in the data bits)
     - beats forwarded
     - 8
   * -
     - a one bit found, and the position of the last one bit
     - 17
   * -
     - damaged
     - 1
   * - frame grant
     - bank parity, refused
     - 2
   * -
     - ``SLICES``
     - 4
   * -
     - ``SLICE_HEIGHT``, ``FRAME_HEIGHT``
     - 26
   * -
     - ``W x bpp_x16``
     - 20
   * -
     - ``CRC_EN``
     - 1
   * -
     - start need
     - 19

The encoder's slice index is also given by the crossing that carries the
record. It is kept because the packer takes the CRC seed ``16 x y + s`` from
the record as one field.

Encoder link side
~~~~~~~~~~~~~~~~~

Each engine gathers its mux words into 256-bit beats on ``clk`` as in release
1.1, and forms the chunk's ``B(L)`` there. Each beat crosses whole as one
entry of the engine's beat crossing, so a link cycle moves one beat and not
two mux words. The gather's queue holds four beats and pushes one entry a
``clk`` cycle. The chunk record follows the chunk's last beat, because the
gather knows the last beat only at the chunk's end and the link side needs the
fields only once the chunk is complete. The link side counts the beats between
records.

This part of the plan was written when the mux-word model emitted at most two
words (96 bits, 0.375 beats) a ``clk`` cycle, which the link side at half of
``clk`` outpaced at 0.5 entries a ``clk`` cycle. The model now steps the line's
last groups at one a cycle with all of their words, and a line-end run can
average up to 0.84 beats a ``clk`` cycle, so at half of ``clk`` the crossing
fills during the run and ``word_ready`` stalls the model. The release deadline
of Budgets, Line-end flush, does not hold then. Before release 2.0 is built,
either the crossing and the gather's queue must hold the run's excess, about
0.34 beats a cycle over 121 cycles, or the deadline must count the crossing at
the slowest allowed ``link_clk``. The crossing's eight entries were sized at
the old rate, for one pointer round trip of about 11 ``clk`` cycles at half of
``clk``.

``word_ready`` is registered, as in release 1.2. It is high when the gather's
queue has room for the two beats that the words already in flight can
complete, and the core's view of the rate buffer has at least four free
lines. The view is 256 less the lines that the gather has produced and the
link side has not yet freed, which counts the beats in the queue, in the
crossing and in the RAM. The freed count arrives through ``hsr_cdc_sync`` a
few cycles late, so the view is never larger than the room. A crossing that is
full holds the queue, which lowers ``word_ready`` as well. Either reset resets
both counts, as it clears both halves of a wrapper, and the gather's queue with
them (Resets of one domain below).

The rate buffer is two single-port banks of 128 x 256, beat parity selecting
the bank, shaped as the receive buffer's banks. In each link cycle it takes
one read of the packer and one write:

* The packer's read takes its bank first. The oldest queued beat is written
  when its bank is free, and the beat behind it as well in a cycle without a
  read.
* The packer reads the RAM in address order (its zero padding beats come from
  no RAM read), so two reads in a row never take the same bank. A queued beat
  therefore waits at most one link cycle, and at most two beats are queued. The
  queue has four entries, so that its ready comes from flops.

The link side keeps the descriptors of up to four complete chunks. A record
waits at the head of its crossing while all four are taken. The packer reads no
configuration bank. It takes ``B(L)``, ``CRC_EN``, the seed and the frame end
from the record, and keeps its strict order and CRC as in release 1.2. A frame
ends with the chunk marked as the last slice of the last line of the frame, or
at the count of the frame cut. A chunk marked frame first does not start while
the packer's frame is still open, so a cut report that arrives late still
closes the old frame before the next one begins. The frame cut is reported as
in release 1.2 (Input repair), through its handshake. A second cut waits on
``clk`` until the first is acknowledged, which costs nothing, because cuts are
at least a line apart and a transfer takes a few cycles.

When the packer ends a frame it sets that bank's bit in the release register,
and the bank release crossing carries the register to ``clk``. ``clk`` releases
each bank and sets ``FRAME_DONE`` once per bit, the older frame first when a
transfer holds both.

Decoder link side
~~~~~~~~~~~~~~~~~

A frame-start beat waits at the demux, which sends the frame-start request.
On ``clk`` the request takes the place of the port's frame-start event of
release 1.2. The register block copies the staging copy, loads the frame's
bank, derives its values and checks it. The frame grant then returns the
bank's parity, the refusal and the fields of the table above, which the link
side keeps per parity. The demux counts slices and lines, forms ``B(L)`` and
checks ``tlast``, ``tkeep`` and the CRC from that copy, as release 1.2 does
from the bank, and the receive buffers take their start need and ``CRC_EN``
from it. ``clk`` loads a parity only after the raster output has released the
bank, and by then every chunk of the frame that used it has left the link
side.

The receive buffers keep the banks and the write queue of release 1.2. The
front's reads are replaced by a forwarder per engine, which reads the buffer in
address order and pushes into the engine's lanes. In each link cycle the
buffer takes one write of the demux and one read of the forwarder. The read
takes its bank first, and a queued beat waits at most two link cycles (one more
than in the encoder, because the forwarder's read address jumps where it drops
the rest of a chunk), so the four-entry queue does not fill. The read-ahead of
release 1.2 is not kept, because the next chunk's first beat waits in its
lane.

The forwarder works through the chunks in order:

#. Once the start rule of Rate control holds for a chunk, in the link
   domain on the whole beats written, it pushes the chunk's first beat with the
   open fields into the chunk's lane.
#. It pushes each further beat as soon as it is written and its lane has
   room.
#. When the chunk is complete, it pushes the rest of the chunk up to the beat
   that holds the last one bit below the end of the coded data, and then the
   close record into the other lane. The beats behind that one are dropped,
   and all beats not yet pushed when the chunk holds no one bit.

Chunks use the two lanes in turn, starting with lane 0 after a reset or an
abort. Ahead of a chunk's first beat, a lane therefore carries the close
record of the chunk before it. The front takes the close record in a line's last
commit, the next chunk's first beat in the parse cycle and its second in the
report cycle, so the line boundary still takes no cycle of its own. A close
record is copied into flops when it reaches the head of its lane, so the last
commit reads flops. The front takes the words of a beat that was dropped as
zeros, from the beat count of the close record. After its last commit the front
pops its lane until the close record is visible, so a one bit in the
padding, which keeps the forwarder on the chunk's tail, cannot hold it. The
lane that the front has left is emptied on ``clk`` up to its next record, one
entry a cycle.

We use two lanes and drop the tail because a chunk usually ends in padding.
The content ``P`` of a line is at least ``B(L) - I``, so up to ``I`` bits
(24 beats at the reset value) follow the coded data, and on a link faster than
the front the lane is full of them when the front reaches the line end.
Release 1.1 skips them by moving a pointer, and a FIFO cannot skip. At zero
blanking on the large build, with ``W = 960`` and 8 bpp on a flat image, popping
them would cost a lane of eight beats and the forwarding of the other 14 at
each line end, 22 cycles or more against a line of 960 cycles in which the
front has no spare cycle (``3G = W``).

Decoder start rule with the link clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``START_BITS`` and the release rule keep their definitions in Rate control
(Decoder start rule), with the rate ``r`` counted in bits per ``clk`` cycle
(Interface, Link clock). The argument of that note carries over for three
reasons.

*Every beat is delayed alike.* A beat counts as arrived when it is written to
the receive buffer. The forwarder reads it in the next link cycle and pushes
it in the one after, and the front can use it once the lane's write pointer has
passed the synchronizer and the word queue has taken the beat, about 2 link
cycles and 4 ``clk`` cycles later (8 ``clk`` cycles at half of ``clk``). The
first beat takes the same path a link cycle later, because the start rule is
registered. The front thus starts the line at least this delay after the rule
holds and sees each later beat no later than this delay after it arrived,
unless the forwarder is still busy with earlier beats. The release argument
holds with the arrivals shifted by the delay, and ``START_BITS`` needs no term
for it. It adds to the latency only.

*The forwarder outruns the front.* The forwarder's read does not wait (port
schedule above), so it moves a beat in each link cycle while beats are
waiting. At half of ``clk`` that is 384 bits per three ``clk`` cycles. The front
takes at most six words (288 bits) per group, and the words before the commit of
group ``n`` are at most ``Fill + n x X`` (``Fill`` at most 359 and ``X`` at
most 215 bits, for 12-bit RGB), that is about 72 bits per cycle over a line. Its
first commit waits for the chunk's first two beats. By the commit of group ``n``
the forwarder has then made at least ``2 + floor(3n / 2)`` beats usable, at
least ``384 + 384 n`` bits, against at most ``min(288 (n + 1), Fill + n x X)``
asked for. Beats that arrived before the line started therefore do not hold the
front, and later beats arrive at most one a link cycle, as fast as the
forwarder moves them.

*The lanes are deep enough.* When the front pops entry ``k - 8`` of its lane,
at most three beats wait in its word queue (16 words), so it consumes at least
seven beats (1,792 bits) before it needs beat ``k``. At 288 bits per three
cycles that takes at least 18 ``clk`` cycles. The pointer round trip is about
12 ``clk`` cycles at half of ``clk``: a link cycle to push, the write pointer
through two ``clk`` flops and a cycle to take the entry, the read pointer
register and the read pointer through two link flops.

Below half of ``clk`` the second and third reasons fail, and the front can
wait inside a line although ``START_BITS`` holds for the rate. The raster
output then leaves gaps and sets ``UNDERRUN`` (Interface, Link clock).

Frame abort and status
~~~~~~~~~~~~~~~~~~~~~~

The demux decides a short frame as in release 1.2, once the beats ahead of
the frame-start beat have entered their receive buffers. The receive buffers
then drop all chunks of the old frame, and each forwarder pushes an abort
record into both its lanes, behind which nothing of the old frame follows. The
link events crossing carries ``SHORT_FRAME``, and its arrival starts the abort
on ``clk`` at once:

* the fronts stop and pop both lanes up to and including their abort records;
* the backs, the output buffers and the raster output act as in release 1.2
  (Frame abort above), and the raster output releases the old bank;
* ``clk`` grants the held frame start only after all lanes have given up their
  abort records and the old bank is free.

No FIFO is flushed from one side. The record alone would let a front decode
the old frame's beats still ahead of it in its lane, and the raster output
could then send more of the old frame, so the abort also travels out of band.

Framing errors, CRC failures, ``SHORT_FRAME`` and ``EXTRA_CHUNKS`` are
registered on ``link_clk`` and sent through the link events crossing. Events
that come while a transfer is open are collected and sent with the next one,
which keeps all sticky bits. A chunk's ``damaged`` flag, which the front
needs for decoding, travels in band in its close record. The status bits do not,
because a complete chunk that an abort drops before its close record leaves
would then lose its CRC failure, which Interface (Decoder input) requires
to be reported.

Resets of one domain
~~~~~~~~~~~~~~~~~~~~

Interface (Resets of one domain) gives what each reset alone does at the ports.
Inside the blocks:

* Encoder, ``link_rst_n`` alone. ``clk`` sees the peer-in-reset level of the
  beat crossings and sets ``LINK_RESET``. Each bank carries a send flag, set at
  its frame start while the crossings' peer-in-reset level is low and
  cleared on a link reset. The gathers drop the chunks of a bank whose flag is
  clear, so the engines keep coding and the input keeps its pace. A dropped
  frame releases its bank on ``clk`` once the gather of each slice has dropped
  its last chunk (the last line of the frame, or the cut frame's last line), or
  at once if all its chunks had left the gathers before the reset. It sets no
  ``FRAME_DONE``.
* Encoder, ``rst_n`` alone. The packer finishes the chunk it is sending, whose
  beats are all in the rate buffer, and sends no release for it. The link side
  then drops its descriptors and empties the rate buffers, and takes nothing
  from a beat crossing until they are empty. The freed count counts only lines
  written after the reset of ``clk``, so the first frame after it finds the
  whole buffer free.
* Decoder, ``link_rst_n`` alone. ``clk`` sees the lanes' peer-in-reset level,
  sets ``LINK_RESET`` and runs the abort above without the lane drain, since
  the lanes are empty.
* Decoder, ``rst_n`` alone. The link side drops the frame in progress, empties
  the receive buffers, forgets its copies of the grant and starts again at
  lane 0. It accepts and discards beats up to a frame-start beat, which waits for
  the grant of the register block once ``clk`` is out of reset. Events of the
  link side are lost while the crossing is closed, as the registers that hold
  them are reset.

``LINK_RESET`` is set when the synchronized level rises while ``clk`` is out of
reset. At power-up the level starts high and only falls, so no event is
raised whichever reset is released first.
