Verification
============

We verify ``hsr_enc`` and ``hsr_dec`` together in one C++ testbench. Both tops
are compiled by Verilator (or by the simulator's Verilator-compatible front
end) and run on one clock. The testbench drives pixels into the encoder,
carries its chunks to the decoder over a model of the link, and checks the
chunks and the decoded pixels against the reference model in ``dv/model``.
Nothing in the testbench depends on the RTL beyond the ports and registers of
``interface.rst``.

Testbench
---------

The testbench is in ``dv/tb``. One executable, ``hsr_tb``, is built for each
configuration and runs one named test per call.

=====================  =======================================================
part                   job
=====================  =======================================================
APB port               one per block, writes the shadowed registers from an
                       ``hsr::Config``, reads them back, sets ``CTRL.ENABLE``
                       and reads the status registers at the end
pixel source           AXI4-Stream beats of ``PIXELS_PER_BEAT`` pixels at the
                       chosen line timing, ``tuser`` on the first beat of a
                       frame and ``tlast`` on the last beat of each line
chunk monitor          compares every encoder output beat with the model's
                       chunks: data within ``tkeep``, ``tkeep``, ``tlast`` and
                       ``tuser``, and zero data in lanes with ``tkeep`` clear
link model             carries the chunk bits to the decoder at the configured
                       rate, or is bypassed with random stalls
pixel monitor          compares every decoded sample with the model's
                       ``decoded`` frame and checks ``tuser`` and ``tlast``
quantization check     forward-transforms the decoded pixels and bounds their
                       error against ``source_coded`` with the QP of each pixel
stability check        a stalled output beat of either block must hold its
                       payload and ``tvalid`` until it moves
stand-ins              model-based blocks with the tops' ports, used to check
                       the testbench itself and to run one RTL block alone
=====================  =======================================================

The main bench (``bench.h``) and the bench of stream errors, registers and
resets (``inject.h``) share one core (``bench_core.h``): the APB ports, the
clock and reset sequence, the stability check and the error list. A check or
port change made there reaches every test of both.

Both ``rst_n`` fall at time zero, before the first clock edge, and are held
low for eight cycles, which covers the two-flop synchronizers and the register
block's extra cycle. Verilator acts on an asynchronous reset only at an edge
and has no unknown start value to fall from, so the testbench evaluates
``rst_n`` high once at time zero and then low. The tops are built with
``--x-assign unique`` and ``--x-initial unique`` and run with
``+verilator+rand+reset+2``, so every flop that reset does not reach starts at
a random value. A synchronized reset whose random start value is low sees no
falling edge, so the flops behind it keep random values up to the first
rising edge, where its low level clears them. The checkers of such a unit
must be disabled by that unit's own reset. One seed gives one start state, so
``make -C dv reset-seeds`` runs two short tests once for each of 16 seeds.

Verilator's ``--x-initial-edge`` is not used. It gives every clocked block a
rising edge at time zero, where the checkers would sample the random start
state.

A failed RTL assertion is counted as a test error at any cycle from time zero
on, reset included, instead of stopping the run, so that the test still
reports its result and its first data difference. A cycle watchdog ends a test
that stops making progress.

Line timing
~~~~~~~~~~~

An engine codes one pixel per clock, so a line of a slice needs at least
``3 x G`` cycles. The line time ``T`` of a test starts from
``max(S x W / PIXELS_PER_BEAT, 3 x G)`` cycles, and three line timings are used:

* Zero blanking. ``T`` is that time, so with as many slices as pixels per beat
  the source sends its lines back to back. With fewer slices the source waits
  for the engines.
* Product timing. ``T`` is that time scaled by 1389/960 on the large build and
  by 1562/1280 on the small build. The product geometry (eight slices of 960
  pixels, or two of 1280) gives exactly 1389 and 1562 cycles.
* Engine rate. The source offers each beat ``PIXELS_PER_BEAT`` cycles after
  the previous one moved, so the slice that takes it receives one pixel per
  clock, the rate at which its engine codes them. ``T`` is
  ``max(S x W, 3 x G)``. Only the flush tests use it.

The source starts a line every ``T`` cycles, or as soon as the previous line
has been taken if that is later, and the link runs at the rate of one line of
chunks per ``T``. The slots count from the start of the run, so when frame 0
waits for its configuration writes, its line 1 follows line 0 with no
blanking. The ``link_start_*`` tests count them from the frame's first beat
instead, and line ``y`` starts ``y x T`` cycles after that beat moved.

Link model
~~~~~~~~~~

The link carries exactly the chunk bits (``B(L)`` per chunk, no beat padding)
at ``S x W x bpp_x16 / 16`` bits per line time. It starts a fixed offset after
the first chunk of a frame is complete in the encoder output: 256 cycles in
most tests, and none in ``product_line`` and the throughput tests, which
measure the latency the way the latency budget counts it. A decoder beat is
offered once the link has delivered its last bit. The test fails on:

* underflow, when a bit is due on the link before the encoder has sent it;
* overflow, when the link holds more than ``NUM_SLICES x 64 Kbit`` (the
  encoder's rate buffers);
* overrun, when the decoder leaves more than 4,096 delivered bits unaccepted,
  because a real link cannot be stalled.

When one chunk takes longer on the link than the engine needs to drain it, both
blocks get ``START_EXTRA = max(0, B - W x r)`` rounded up, where ``r`` is the
link rate in bits per cycle. A chunk crosses the link at the full rate, so
``W x r`` is what arrives while the engine codes the line. The same value is
written to the encoder, which ignores it.

With backpressure on, the link model is bypassed. Both outputs see a random
``tready`` (55 % on the encoder, 60 % on the decoder by default) and the chunk
beats reach the decoder with a random ``tvalid`` (65 %), so stalls fall in the
middle of chunks and lines. A test can change the three figures, and can add a
long stall of the encoder output (``tready`` low for ``N`` cycles, then ``N``
cycles of random stalls, repeated). It can also hold the decoder output off
in turns of holds and runs, of fixed or random length, with the random
``tready`` inside the runs (Decoder input backpressure below).

The ``link_start_*`` tests start the link at the edge at which the frame's
first chunk beat moves, a whole chunk earlier than the throughput tests, so
that the frame's first chunk sets the slot of every later one. The link
drains into a buffer of 512 bits, and the encoder's ``m_axis_tready`` is high
while the beat it offers fits beside the bits not yet carried. A chunk whose
first beat comes later against its line than the frame's first chunk did then
underflows the link. Every test prints the least margin of a chunk's first
beat (``measure link_margin``, from the frame's second chunk on) and, after an
underflow, the cycles short and the most bits missing
(``measure link_underflow``).

``one_slice_line_timing`` programs ``START_EXTRA`` exactly as the decoder
start rule gives it, ``ceil(max(0, B - W x r))`` with the longest ``B(L)`` of
the row, instead of the rounded-up value with a margin that the other tests
use.

The throughput tests, ``product_line``, ``zero_blanking_latency`` and
``one_slice_start_bits`` also write ``START_BITS`` from the link rate ``r``,
by the formula of the decoder start rule (``rate_control.rst``), with the
format's ``X``, ``Lmax_s`` and ``M - I``. Every other test leaves it at zero
and runs the release rule, except ``underrun_slow_link``, which writes two
beats (512 bits) against a link that needs about twenty.

Configuration between frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When frame ``f + 1`` has a different configuration, the testbench writes it
to each block on its own. The encoder is written once it has taken the start
of frame ``f`` and the source is half way through it, and the decoder once it
has taken the start of frame ``f`` and half of its chunk beats. The source
holds the start of frame ``f + 1`` until the encoder's writes are done, and the
link holds its first chunk beat until the decoder's are. The two blocks can
therefore be frames apart, as they are under long encoder backpressure. The
model codes frame ``f`` with the old configuration, so any early effect of a
write shows up as a mismatch.

``update_hold`` replaces the writes around its hold frame ``h``. Half way
through frame ``h - 1`` each block gets ``CTRL = ENABLE | UPDATE_HOLD`` and
the first half of frame ``h + 1``'s registers. Frame ``h`` then starts, and
must run with frame ``h - 1``'s settings. Half way through frame ``h`` the
second half is written, ``CTRL.UPDATE_HOLD`` is read back and cleared, and
the staging copy is read back with frame ``h + 1``'s values.

Refused frames
~~~~~~~~~~~~~~

A test can contain frames whose configuration the build refuses. The source
sends such a frame in full and the encoder must take every beat. The
testbench expects no chunk from it, and puts a chunk frame of the refused
geometry with random data on the decoder's input where the encoder's chunks
would have been. The decoder must take it and send no pixel. A chunk or pixel
of a refused frame shows up as a mismatch against the next frame. The
stand-in chunks have no link time of their own: they move a beat a cycle as
the decoder takes them, and the next frame's link starts once the last of them
has moved, because they stand in the stream ahead of that frame. A link that
started earlier made ``random_refused`` fail on the large build with soak
seed 5203, while the decoder was still taking the stand-in chunks.

Random configurations
~~~~~~~~~~~~~~~~~~~~~

A random test draws its frames from its case seed when it is chosen, so the
fixed seeds of the suite give fixed configurations and ``--seed`` draws new
ones. Every configuration comes from ``draw_config`` in ``dv/tb/cases.cpp``,
and a draw that the build refuses is drawn again. A limit added to the
interface is therefore added in that one function and in the model's refusal
check. The log of the test prints every drawn frame with its tables.

==============  ==============================================================
field           drawn from
==============  ==============================================================
geometry        1 to ``NUM_SLICES`` slices, ``W`` from 288 to
                ``MAX_SLICE_WIDTH`` in whole beats (two draws in three from
                the narrowest quarter), slice rows of 1 to 4 lines, at most 4
                lines a frame (64 in the long suite)
format          8, 10 or 12 bits, YCbCr one time in three, ``PQ_EN`` one in
                four, ``BP_EN`` and ``ICH_EN`` each one in two (both set in
                ``bp_ich_random_0x``), ``CRC_EN`` clear one time in four
rate            ``BPP_X16`` from 128 to 288
tables          the defaults one time in two, otherwise ``I`` from ``f`` to
                ``f + 12000``, ``M`` from ``I + X`` up to 16,000 more (at most
                32,767), ``RC_TH`` ascending within ``M``, each ``RC_OFS`` within
                8 of its default, ``QP_BASE`` up to ``QP_MAX``, and the other
                fields anywhere in their bits (``FLAT_TH`` up to eight times and
                ``PQ_THR`` up to four times the default)
==============  ==============================================================

``CRC_EN`` comes from a generator of its own, seeded from a copy of the case's
generator at the start of each frame's draw. The case's generator therefore
gives every other field as before, and the fixed seeds of the suite keep their
geometry, format, rate and tables (``random_06`` and the refused frame of
``random_refused`` now run with ``CRC_EN = 0``). The tables are drawn from
``f`` with the field, which is within the rules either way. ``CRC_EN`` is set
before the refusal check, because without the field narrower widths and lower
offsets are accepted. A draw that the check would refuse with the field can
then be kept, and the test's later frames differ from before.

``random_refused`` breaks one limit of its middle frame: the slice count, the
width's range or alignment, the rate (1 to 7.9 or 18.1 to 31.9 bpp, so that
every chunk keeps at least one beat), the height, ``BIT_DEPTH`` code 3 or the
rate model.

Closing checks
~~~~~~~~~~~~~~

After the last pixel the testbench waits two line times, in which neither
block may send a beat. Both blocks must then read ``ID``, ``VERSION`` and
``BUILD`` as specified (checked at the start), ``STATUS`` with ``FRAME_DONE``
set when a frame was accepted, ``CFG_REFUSED`` set when one was refused and no
other bit, ``FRAME_COUNT`` equal to the accepted frames, ``CFG_REFUSAL`` equal
to the reasons of the last refused frame (zero without one), ``SLICE_ERR``
zero, and ``irq`` low. Enabling the set ``STATUS`` bits must raise ``irq``,
and clearing ``STATUS`` must drop it again. ``UNDERRUN`` must be clear except
in ``underrun_slow_link``, and it is not checked in the backpressure tests,
whose random link may fall behind any start rule.

A frame start must wait while its bank holds frame ``f - 2``. In a test
without refused frames, the encoder taking the start of frame ``f`` before
the last chunk beat of frame ``f - 2``, or the decoder taking it before the
last pixel beat of frame ``f - 2``, is an error.

Quantization bound
~~~~~~~~~~~~~~~~~~

Each decoded pixel is forward-transformed and compared with the model's
``source_coded``. The bound per component follows the group's mode and the
shift ``q`` of ``pixel_qp``:

======  ==========================================
mode    bound on ``|coded - source|``
======  ==========================================
DPCM    ``2^(q-1)``, zero at ``q = 0``
BP      ``2^(q-1)``, zero at ``q = 0``
ICH     ``2^q >> ICH_SHIFT``
coarse  ``2^(b_k - 1) - 1``
======  ==========================================

The RGB clamp of the inverse transform can move a pixel away from its coded
value. A pixel that breaks the bound while one of its decoded RGB components
sits at 0 or at the top value is counted as exempt and not failed. The count
is printed.

Tests
-----

Every test runs on both builds with fixed seeds. The ``make test`` suite uses
small frames of two to six lines, except where a test needs more.

=====================  =======================================================
test                   checks
=====================  =======================================================
``basic_rgb8``         8-bit RGB at 8 bpp on every slice
``first_line_group``   one-line slice rows, so every line is the first of its
                       row; ``W = 296`` is not a multiple of 3 or 16
``width_392``          a width that is not a multiple of 3 or 16, 10 bits
``width_max``          one slice of ``MAX_SLICE_WIDTH``
``noise_8bpp``         white noise at 8 bpp on the widest slices; on the
                       small build the model must reach fullness region 15
``noise_low_th``       the same with ``RC_TH[14]`` lowered to 6912, so that
                       region 15 is reached on both builds
``rate_129_narrow``    129/16 bpp over a 240-line slice row at ``W = 296``,
                       product timing
``zero_blanking``      every slice at ``W = 288`` for 48 lines with no
                       blanking; the decoder output lines must start no
                       further apart than the source lines
``rate_fraction_3``    a fractional rate on every slice
``backpressure``       random stalls on both outputs, link bypassed
``backpressure_12b``   the same with 12-bit YCbCr
``mid_frame_write``    every shadowed register rewritten in the middle of
                       frame 0, taking effect at frame 1
``three_frames``       three frames back to back with one configuration
``upper_bits``         random bits above the sample depth on the input
``rgb10_160`` ..       the formats: RGB at 10 and 12 bits, YCbCr at 8, 10 and
``ycbcr12_288``        12 bits, up to 18 bpp
``pq_text_10b/12b``    PQ HDR text with ``PQ_EN`` set
``ich_thrash_dpcm``    40 alternating colours with the colour history off
``testsrc2_8b`` ..     ffmpeg's testsrc2, smptehdbars and mandelbrot at 8, 10
``mandelbrot_12b``     and 12 bits
``product_line``       product geometry and line timing, four lines; fails
                       unless the targets below are met
``throughput_*``       product geometry at 8, 129/16, 12.5 and 18 bpp, each
                       on noise, text and a gradient, at product timing and
                       at zero blanking, 16 lines, BP and ICH on; fails
                       unless the throughput targets below are met
``rate_129_3840``      small build: 129/16 bpp over a 3840-line slice row
                       of 328 pixels with no blanking (corner cases below)
``random_00`` .. 07    one or two frames, each with random slices, width,
                       rate, depth, format, modes, heights, tables and image,
                       with junk above the sample depth; every third test
                       with backpressure
``random_refused``     three random frames, the middle one with one limit
                       broken, which both blocks must refuse
=====================  =======================================================

The tests above, except the random ones, clear ``BP_EN`` and ``ICH_EN``, so
that DPCM and coarse groups are checked on their own. The following tests set
them.

=====================  =======================================================
test                   checks
=====================  =======================================================
``bp_text``            block prediction on text
``bp_far_offsets``     runs of seven, eight and nine random colours from
                       ``x = 9`` on; the model's chunks must hold BP groups
                       with each of the offsets 7, 8 and 9 from group 3 on
``ich_ui``             colour history on UI panels
``ich_thrash``         33 or more alternating colours with BP and ICH on
``bp_ich_pq_text``     every mode on PQ HDR text
``bp_ich_random_0x``   random configurations with every mode
=====================  =======================================================

The following tests cover the findings of the design review
(``design_review.rst``). Each one fails if its cover point, taken from the
model before the run, is missed.

=============================  ===============================================
test                           checks
=============================  ===============================================
``flat_18bpp``                 flat grey at 18 bpp, 8 and 12 bits, with
                               ``I = f + 18`` so that stuffing starts at group
                               0 (cover: stuffing in every frame)
``noise_12bit_qp0``            12-bit RGB noise at 18 bpp with ``QP_BASE``,
                               ``RC_OFS``, ``ACT_DELTA`` and ``FLAT_DELTA``
                               zero (cover: every free group at QP 0)
``noise_8bit_qp_top``          8-bit RGB noise with ``QP_BASE = 12`` and every
                               ``RC_OFS`` at 8, so that each region lies above
                               ``QP_MAX`` (cover: every free group at QP 15)
``link_small_18bpp``           small build: 18 bpp at ``W = 1280`` with noise
                               over the left half of every slice, product
                               timing, link at the exact rate from the first
                               complete chunk; no underflow and full output
                               rate within every line
``short_frames_backpressure``  seven two-line frames rotating three
                               configurations, encoder output held off for
                               2,000 cycles at a time, random decoder stalls
                               (cover: a frame start waited for its bank)
``min_width``                  ``W = 288`` at 8 bpp, 8 and 12 bits
``refused_width``              a good frame, then ``W = 280`` refused
                               (``CFG_REFUSAL = 0x2``)
``bp_left_edge``               text strokes in the first columns of every
                               slice on every line, BP on (cover: BP in group
                               0)
``ich_line_start``             ICH on, ``ICH_SHIFT = 0``; each line ends in
                               six colours and then six new ones, and the next
                               line starts with both sets; zero blanking, no
                               encoder stalls, 60 % decoder ``tready`` (cover:
                               ICH in the first two groups of a later line)
``noise_18bpp_small``          small build: 18 bpp noise at ``W = 1280`` with
                               ``I = f + 82``, ``M = I + X + 64`` and
                               ``RC_TH`` scaled by ``M / 8192``, product
                               timing, link at the exact rate
``refused_then_three``         ``W = 280`` refused in the first frame, then
                               three good frames
``update_hold``                a frame start between the two halves of an
                               update under ``UPDATE_HOLD``, then the updated
                               frame
``one_slice_line_timing``      one slice of ``MAX_SLICE_WIDTH`` at product
                               timing, exact ``START_EXTRA``, link from the
                               first complete chunk; full output rate within
                               every line
``one_slice_start_bits``       as ``one_slice_line_timing`` with
                               ``START_BITS`` from the link rate instead of
                               ``START_EXTRA``; full output rate within every
                               line
``underrun_slow_link``         one slice at product timing with
                               ``START_BITS`` of 512 bits and only
                               ``IRQ_ENABLE.UNDERRUN`` set: at least one gap
                               inside a line, ``irq`` rising after the first
                               gap, ``STATUS.UNDERRUN`` in the closing reads,
                               every pixel bit-exact (cover:
                               ``c_dec_underrun``)
``register_tables``            every ``RC_TH``, ``RC_OFS`` and ``PQ_THR``
                               entry and every field of ``RC_QP``, ``FLAT``
                               and ``RAMP`` away from its default, frame 1's
                               values written during frame 0; the staging copy
                               is read back after each write set (cover: the
                               model's chunks change when any one written
                               field is put back to its default, in frame 0
                               or frame 1)
=============================  ===============================================

The reset tests follow the ``Resets`` section of ``interface.rst``. They run
on the reset values of the shadowed registers (one slice of 288 pixels, eight
lines, 8 bpp, BP and ICH on), and every port that can accept a transfer
(``pready``, ``s_axis_tready``) or offer one (``m_axis_tvalid``, ``irq``) must
be low while ``rst_n`` is low and at the first three rising edges after it
rises. ``rst_n`` is changed half a cycle away from the clock edges, so the
synchronizer adds no cycle.

=============================  ===============================================
test                           checks
=============================  ===============================================
``reset_first_cycle``          frame 0's first beat is offered to both blocks
                               from three cycles before the release, an ID
                               read of the decoder is in its access phase
                               across it and one of the encoder has its setup
                               cycle in the cycle of the release; the ports
                               stay closed, each read completes at the fourth
                               edge (fifth allowed) with the right value, the
                               shadowed registers read their reset values and
                               the frame is bit-exact
``reset_decoder_mid_traffic``  the decoder alone is reset for four cycles half
                               way through its output of frame 0 and then
                               programmed again; the rest of frame 0 is
                               accepted and dropped (``EXTRA_CHUNKS``), frame
                               1 is bit-exact and ``FRAME_COUNT`` is 1
``reset_encoder_mid_traffic``  the encoder alone is reset half way through
                               frame 0 and programmed again, and the source
                               starts over with frame 1; the link delivers
                               the part of frame 0 that was sent, the decoder
                               output of frame 0 stops at a line end and is
                               exact up to the line in progress at the cut,
                               which may end in fill beats (zero samples),
                               ``SHORT_FRAME`` must be set once frame 1 comes
                               out, and frame 1 is bit-exact on both blocks
=============================  ===============================================

The source drops its beat when the encoder is reset, as a source on the same
reset would, so the encoder does not set ``EXTRA_LINES``.

Stream errors, registers and resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests follow ``Stream errors`` and ``Interrupt`` in ``interface.rst``
and ``Slice errors`` in ``bitstream.rst``. Each block gets its own scripted
input, and the decoder takes either its own script or the encoder's output.
The expected chunks, pixels, ``STATUS`` and ``SLICE_ERR`` come from the
model's handling of the damaged stream (``hsr_model_errors.cpp``), and a slice
error must fill from exactly the failing group that the model finds. Most run
two to six lines of 8 bpp to 10 bpp at a slice width close to the minimum.

The closing reads compare ``STATUS`` and ``IRQ_PENDING`` whole on both blocks.
``SLICE_ERR``, ``CRC_ERR``, ``SLICE_ERROR`` and ``CRC_ERROR`` are sticky, so
the scripted tests also check them at each frame boundary: when a decoder
frame ends complete and another frame start follows, that start waits until
the frame's last pixel beat has gone out, its last chunk beat moved 32 cycles
before, and the four have been read against the model's bits for that frame
and cleared (``SLICE_ERR`` per bit and apart from ``SLICE_ERROR``,
``CRC_ERR`` apart from both, as in the closing reads). The beats on the link
and their order stay as scripted; only the frame start waits. The bits of a
frame cut by the next start are checked with the next frame's, because its
output ends only once that start has moved, and those of the last frame in
the closing reads. The directed sequences (``err_register_*``,
``err_slice_error_meet``, ``err_reset_*`` and the decoder sequences
``err_short_frame_behind_output``, ``err_short_frame_behind_output_sweep``,
``err_damaged_chunk_once``, ``err_enable_clear_start_held``,
``err_slice_err_meets_crc``,
``err_short_frame_edge`` and ``dec_front_*``, and the encoder sequence
``err_enc_early_start_done_edge``) keep their own checks. The decoder sequences let frame starts
follow at once, and most of them enable the decoder's events and name each
change of ``irq``, which must hold its level in every other cycle.
``UNDERRUN`` must stay clear in every one of these tests, those with stalls
included, because the encoder sends a chunk only once it is complete and the
scripts hold whole chunks, so no chunk reaches the decoder later than its start
rule allows. ``dec_front_slow_link`` is the exception. Its link brings fewer
bits a cycle than the engines decode, below what ``START_BITS`` assumes, so
``UNDERRUN`` is expected there exactly when ``m_axis_tvalid`` fell inside a
line while ``tready`` was high, and its interrupt is not enabled.

========================================  ========================================
test                                      checks
========================================  ========================================
``err_field_header`` ..                   a flipped bit in a group header, size
``err_field_coarse``                      prefix, suffix, BP offset (set to 9 to
                                          15), ICH index or coarse code; slice
                                          error where the model finds one, fill,
                                          next slice row exact
``bp_left_edge_offsets``                  no error: the BP offsets of groups 0
                                          to 2 are rewritten to other offsets
                                          that predict the same pixels there,
                                          which the encoder never sends, so that
                                          every offset from 1 to 9 reaches past
                                          ``x = 0``; the model must decode the
                                          same pixels as before, and the decoder
                                          the model's pixels
``err_field_padding``                     a one bit between a line's last word
                                          and ``B(L)``; slice error at the line's
                                          last group, fill from there, next slice
                                          row exact
``err_field_substream_padding``           a one bit behind a substream's last
                                          element within its words; as above
``err_last_group_prefix``,                a size prefix out of range, or coarse
``err_last_group_coarse``                 code ``10``, in the last group of line
                                          0, the only slice error of the frame
                                          and of that reason in the model;
                                          the front opens the slice's line 1 in
                                          that group's parse cycle and must turn
                                          it to fill, next slice row exact
``err_last_group_prefix_row_end``         the same in a slice row's last line,
                                          where the line opened in that cycle
                                          starts the next row and decodes exactly
``err_field_stuffing``                    a flipped stuffing bit, which the
                                          decoder skips; no slice error and the
                                          frame exact
``err_random_flip_0`` .. 2                a random flip that the model finds to
                                          be a slice error, the last with stalls
``err_random_flips_all_slices``           flips in every slice of the first slice
                                          row and in slice 0 of the second
``err_tlast_early``,                      a wrong ``tlast`` or ``tkeep`` on a
``err_tlast_missing``,                    chunk of line 0; the damaged line is
``err_tkeep_extra``,                      decoded from the beats as they came,
``err_tkeep_hole``                        the slice's next line is fill from its
                                          first group, chunks counted by ``B(L)``
``err_tlast_missing_row_end``,            a wrong ``tlast`` or ``tkeep`` on a
``err_tkeep_extra_row_end``               chunk of the first slice row's last
                                          line; slice error without fill, next
                                          slice row exact, the second with stalls;
                                          the decoder's ``SLICE_ERROR`` interrupt
                                          is enabled from the start and must be
                                          low up to the second edge after the
                                          chunk's first beat whose ``tlast`` or
                                          ``tkeep`` disagrees with ``B(L)`` moves
                                          and high from there, and ``SLICE_ERR``
                                          is read back right after that beat
                                          (also in the ``_last_line`` tests)
``err_tkeep_extra_height_1_row_end``      the same in one-line slice rows, where
                                          every line ends a row
``err_tlast_missing_height_3``            a missing ``tlast`` on line 0 of
                                          three-line slice rows; fill over lines
                                          1 and 2, next row exact
``err_damaged_chunk_once``                ``tkeep`` 0x0000FFFF on beats 1 and 7
                                          of a chunk, beat 7 offered 300 cycles
                                          after beat 6 and after ones were
                                          written to ``SLICE_ERR`` and
                                          ``STATUS``; ``SLICE_ERR``,
                                          ``SLICE_ERROR`` and ``irq`` set at
                                          beat 1 and never again by beat 7, with
                                          every event enabled and ``irq`` checked
                                          in every cycle
``err_tlast_missing_abort``               a missing ``tlast`` on a chunk of line
                                          0, and the next frame start right after
                                          line 0, before the slice's next line
                                          fails; ``SLICE_ERR`` set for the chunk
                                          that arrived, ``SHORT_FRAME``, the next
                                          frame exact
``err_tkeep_extra_abort_mid_chunk``       an extra ``tkeep`` lane on line 0 and
                                          the next frame start inside the slice's
                                          chunk of line 1; as above
``err_syntax_tlast_same_line``            a syntax error and a missing ``tlast``
                                          on the same chunk of line 0; fill from
                                          the syntax error's group
``err_syntax_after_tlast``                a missing ``tlast`` on line 0 and a
                                          syntax error from group 1 on in the
                                          slice's line 1; fill from group 0 of
                                          line 1
``err_syntax_tlast_row_end``              a syntax error and a missing ``tlast``
                                          on a chunk of a row's last line; fill
                                          from the syntax error's group to the end
                                          of the row, next row exact
``err_tlast_early_last_line``,            a wrong ``tlast`` on a chunk of the
``err_tlast_missing_last_line``           frame's last line; slice error without
                                          fill, the line decoded from the beats as
                                          they came, next frame exact
``err_chunk_missing``,                    a chunk lost or sent twice on the link;
``err_chunk_inserted``                    later chunks shift slice, then
                                          ``SHORT_FRAME`` or ``EXTRA_CHUNKS``, next
                                          frame exact
``err_short_frame_line``,                 a frame start after half a frame, at a
``err_short_frame_mid_chunk``             chunk boundary or inside a chunk;
                                          ``SHORT_FRAME``, whole lines out, cut
                                          chunk not flagged
``err_short_frame_behind_output``         frame 1 ends a beat into its fourth
                                          chunk, and frame 2 starts while the
                                          whole frame 0 still leaves the output
                                          under ``tready`` in one cycle of
                                          twenty; frame 0 exact, ``FRAME_DONE``
                                          and ``FRAME_COUNT`` 1 at its last beat,
                                          nothing of frame 1, ``SHORT_FRAME``,
                                          frame 2 exact
``err_short_frame_behind_output_sweep``   nine frames of 8 to 16 lines with 1 or 2
                                          slices, each abandoned a few beats in,
                                          inside its line 0 or 1 or a beat before
                                          that line's end, while the whole frame
                                          before it is still decoded or leaves the
                                          output under ``tready`` at 5, 20 or 60
                                          percent, the start waiting for that
                                          frame's middle or last line in some of
                                          them. Whole frames exact with
                                          ``FRAME_DONE``, ``SHORT_FRAME`` and
                                          ``FRAME_COUNT``, nothing of the
                                          abandoned frames, last frame exact
``err_extra_chunks``,                     chunk beats after a frame's last chunk
``err_chunks_before_start``               or before the first frame start
``err_enc_short_line`` ..                 every encoder input error of the table
``err_enc_start_with_tlast_early``        in ``interface.rst``, checked on the
                                          encoder's chunks and on the decoded
                                          frames; two of them again with stalls
``err_refused_*``                         refused frames for every
                                          ``CFG_REFUSAL`` bit and several at once,
                                          dropped on both blocks
``err_write_after_start``                 registers written right after a frame
                                          start act from the next frame
``err_update_hold_edges``                 ``UPDATE_HOLD`` at the first frame after
                                          reset and after a refused frame
``err_register_meet``                     a read, a W1C write and an
                                          ``IRQ_ENABLE`` write whose access cycle
                                          ends at the edge that sets
                                          ``FRAME_DONE``, and the cycles at which
                                          ``irq`` rises and falls
``err_slice_error_meet``                  eight frames with one flip each under
                                          back-to-back W1C writes of
                                          ``SLICE_ERROR``, shifted by one cycle
                                          per frame, with only ``SLICE_ERROR``
                                          enabled; every event gives an ``irq``
                                          pulse of one cycle, or of two where it
                                          met a write and won (cover: at least
                                          one such meeting)
``err_slice_err_meets_crc``               a flip in chunk 0 that only the CRC
                                          finds, and a W1C write of
                                          ``SLICE_ERR[0]`` whose access cycle
                                          ends at the edge at which the CRC
                                          failure sets the bit, two edges after
                                          the chunk's last beat; the bit stays
                                          set, ``irq`` of ``CRC_ERROR`` alone
                                          rises at the next edge, no RTL
                                          assertion
``err_enable_clear_start_held``           ``CTRL = 0`` while the frame-start
                                          beat waits in the skid register for
                                          its bank, and ``CTRL = 1`` 30 cycles
                                          later; ``s_axis_tready`` low up to the
                                          second write, the frame exact, no RTL
                                          assertion, ``irq`` checked in every
                                          cycle
``err_enc_early_start_done_edge``         frames ended after 1, 72, 100 and
                                          215 beats, and after line 0 with the
                                          frame start from 3 edges before to 8
                                          after the old frame's last chunk beat,
                                          between whole frames, with only
                                          ``FRAME_DONE`` enabled; each rise of
                                          the encoder's ``irq`` to the cycle
                                          that the early frame start row of
                                          ``interface.rst`` gives
``err_short_frame_edge``                  frames ended after 64, 2, 1 and no
                                          idle input cycles, inside a chunk, and
                                          with the frame-start beat in the skid
                                          buffer behind an input stalled by a
                                          held output, with only ``SHORT_FRAME``
                                          enabled; each rise of the decoder's
                                          ``irq`` to the cycle, and behind the
                                          stalled input after the output moves
``err_register_access``                   read-only registers, byte strobes,
                                          ``paddr[1:0]``, unmapped addresses and
                                          ``prdata`` outside read accesses
``dec_front_back_to_back``                a frame at the reset values and right
                                          behind it two slices of 288 with
                                          ``M - I = X``, a beat a cycle; every
                                          pixel exact, no RTL assertion, every
                                          event enabled, and each ``FRAME_DONE``
                                          pulse on ``irq`` to the cycle
``dec_front_slow_link``                   twelve frames of four slices of 288 at
                                          ``RATE`` 149 with ``START_BITS`` 355
                                          and noise, each beat offered once a
                                          link of 9 bits a cycle has brought it
                                          (large build); as above
``err_reset_*``                           a reset of the encoder alone (with and
                                          without the decoder) or the decoder alone
                                          in the middle of a frame; ports closed,
                                          registers at reset, first access and beat
                                          in the first open cycle, next frame exact
========================================  ========================================

Chunk CRC
~~~~~~~~~

The testbench writes ``FORMAT.CRC_EN`` from ``hsr::Config``, whose default is
1 as the register resets, so the whole suite runs with the CRC on both builds
unless a test says otherwise; the random draws clear it one time in four
(Random configurations). The stream bench expects ``CRC_ERR`` and
``STATUS.CRC_ERROR`` from the model's CRC failures, frame by frame (Stream
errors, registers and resets), and the normal bench
requires ``CRC_ERR`` to read zero at the end of every clean run. The model
checks the CRC of every chunk that arrived whole without a framing error, and
marks a failing chunk damaged as a wrong ``tlast`` does.

========================================  ====================================
test                                      checks
========================================  ====================================
``crc_min_width_8b``,                     each format at its smallest width
``crc_min_width_12b``                     with ``CRC_EN = 1`` at 8 bpp (RGB 8
                                          at 288, RGB 12 at 296 or 294), coded
                                          and decoded exactly; prints the
                                          share of coarse groups and fails if
                                          group 0 of any line is coarse
``crc_min_width_refused``                 RGB 12 one width step below its
                                          minimum with ``CRC_EN = 1``, accepted
                                          with ``CRC_EN = 0``, then refused
                                          with ``CRC_EN = 1`` as the test's
                                          last refused frame, so that the
                                          closing ``CFG_REFUSAL`` reads the
                                          CRC rule's ``SLICE_WIDTH``; the case
                                          list fails unless the model refuses
                                          that frame for the width alone and
                                          accepts it with ``CRC_EN = 0``
``crc_min_width_refused_8b``              RGB 8 one width step below 288,
                                          refused with ``SLICE_WIDTH`` by the
                                          plain minimum (with either
                                          ``CRC_EN``, checked in the case list)
``crc_initial_offset``                    ``I = f + 32 + 18`` on noise at
                                          ``W = 288`` exact, one less refused
                                          with ``RATE_MODEL``
``crc_field_beat_aligned``                ``I = f + 32 + 18`` on noise at
                                          ``W = 352``, where ``B(L) mod 256``
                                          is 0 and a chunk has a one bit
                                          within 256 bits below the field
                                          (the case list fails otherwise);
                                          encoder chunks and pixels exact
``crc_field_positions``                   one frame each at ``B(L) mod 256``
                                          of 0, 1, 31, 32 and 255, so the field
                                          ends a beat, crosses a beat boundary
                                          or fills the last beat alone;
                                          encoder chunks and pixels exact
``crc_backpressure_last_beat``            random stalls with the field across
                                          two beats and alone in the last beat,
                                          and a frame of 18 bpp on the widest
                                          slices, whose chunks exceed the 64
                                          beats after which the receive buffer
                                          can refuse a last beat (cover, per
                                          frame: a chunk's last beat held on
                                          the encoder output in the two frames
                                          whose field reaches the last beat,
                                          and on the decoder input in the
                                          frame of long chunks)
``crc_enable_mid_frame``                  ``CRC_EN`` written in the middle of
                                          each frame, on, off, on; each frame
                                          runs with its own value
``crc_random_flips_0`` .. ``3``           four frames with one flip each at a
                                          random bit ``0 .. B(L) - 1`` of a
                                          random chunk, not chosen by its
                                          outcome, then a clean frame; the
                                          model must flag every flip and keep
                                          every pixel outside the slice row
                                          exact, and the RTL must match it,
                                          ``CRC_ERR`` and ``SLICE_ERR`` frame
                                          by frame
``crc_random_flips_data``                 the same with the flip at a random
                                          bit of the chunk's mux words, where
                                          about a third of the flips still
                                          parse and only the CRC finds them;
                                          frames with a flip each follow the
                                          first four until one flip parses,
                                          and the plan fails if none of 24
                                          does (about one seed in 50,000)
``crc_field_flip``                        a flip in the field, in a row's first
                                          line (fill from the next line) and
                                          in its last (no fill), each frame in
                                          another slice (``(seed + f) mod
                                          S``); the model must report the CRC
                                          failure alone, and each frame's
                                          ``CRC_ERR`` and ``SLICE_ERR`` are
                                          read at its end
``crc_padding_below_field``               a one bit at ``B(L) - 33`` with a
                                          field that covers it; a padding
                                          error with ``SLICE_ERR`` and no
                                          ``CRC_ERR``
``crc_chunk_lost``,                       a chunk lost or sent twice on the
``crc_chunk_repeated``                    link at a constant ``B(L)``; every
                                          later chunk fails its CRC, then
                                          ``SHORT_FRAME`` or ``EXTRA_CHUNKS``
``crc_mismatch_decoder_on``,              ``CRC_EN`` different on the two
``crc_mismatch_decoder_off``              sides; a slice error in every slice,
                                          then a frame with matching settings
                                          exact
``crc_failure_then_abort``                a CRC failure in line 0 and a frame
                                          start after line 0; ``CRC_ERR``,
                                          ``SLICE_ERR`` and ``SHORT_FRAME``
========================================  ====================================

Seventeen release tests run again with ``CRC_EN = 0`` under the name
``<test>_crc_off`` (``add_crc_off_copies`` in ``dv/tb/crc_cases.cpp``), among
them ``basic_rgb8``, ``backpressure``, ``mid_frame_write``,
``err_random_flip_0``, ``err_field_padding`` and ``err_chunk_missing``. Some
tests run with ``CRC_EN = 0`` only, and their purpose says why:
``err_field_suffix``, ``err_field_stuffing`` and ``bp_left_edge_offsets``
need a change that the decoder cannot see, which the CRC would flag;
``err_tkeep_hole`` clears the last byte lane, which must hold only padding;
``err_slice_error_meet`` needs one slice error event per frame, and a flip
that breaks the syntax also fails the CRC; the 12-bit frame of ``min_width``
is at ``W = 288``, below the RGB 12 minimum with the CRC.

``make -C dv flip-seeds`` runs the random flip tests above over 20 seeds each.
The model's own tests (``make -C dv/model test``) check the CRC function
against the check value ``0xE3069283`` and the example of ``bitstream.rst``,
compare the model's chunk CRC with a bit-serial computation written from the
specification for fields at every beat position, and check the minimum widths
and the initial offset check on both builds.

The chunk demux is also tested alone by ``make -C dv/unit/dec_crc test``,
which ``make test-unit`` runs. It sends 300 frames of random chunks with
random stalls on the link and at the receive buffers, at budgets whose
``B(L) mod 256`` is 0, 1, 2, 31, 32, 33, 224, 225 or 255, and computes each
chunk's CRC in C++ from the definition in ``bitstream.rst``. A chunk is clean,
has one flip below ``B(L) - 32``, in the field or past ``B(L)``, carries the
CRC of another line, or has a ``tlast`` or ``tkeep`` error. Some frames are
cut by the next frame start and some run with ``CRC_EN = 0``. The bench checks
the CRC failure pulse, the damaged flag and the framing event of every beat
in their cycle, and fails if any of these kinds of chunk did not occur.

These tests do not show that the 256-bit step of ``hsr_crc_step`` equals 256
serial steps for every input. The formal proof ``crc_step`` of ``make formal``
does. It checks zero and every input with a single state or beat bit set,
which is enough because both forms are linear over GF(2). The proof over all
``2^288`` inputs at once did not close in 5 to 10 minutes with three engines.
The same property runs as a concurrent assertion in simulation.

``FRAME_COUNT`` wrapping is not tested. The counter is 32 bits wide, resets to
zero and cannot be written, so a wrap needs ``2^32`` frames. The shortest
legal frame is one line of one 288-pixel slice, at least 288 cycles at one
pixel per clock, so a wrap takes over ``1.2 x 10^12`` cycles, about six years at
the few thousand cycles a second that the testbench reaches.

The event of ``err_register_meet`` is placed from the frame's last beat. The
block registers the event once before ``STATUS``, so we take the bit to be
set at the edge after the one at which the beat moves and ``irq`` to rise one
edge later. The access that meets the event is in its setup cycle while the
beat moves.

Mux-word model
~~~~~~~~~~~~~~

The mux-word model and its three balance FIFOs are also tested alone by
``make -C dv/unit/enc_mux run``, which ``make test-unit`` runs. Each of eight
seeds sends 300 lines of random elements through a three-cycle coder
pipeline, with lines of 2 to 427 groups, element lengths from one bit to
``Lmax_s`` in runs of short, long and mixed lengths, frame and slice-row
marks, a random format in each bank and random rate-buffer backpressure.
Every line's words must equal those of a C++ request model written from
``bitstream.rst``, and the bench fails if the coders are stalled after the
rate buffer has been ready for 3,000 cycles.

The model's checker asserts in every simulation of the model:

* every word that the model may request before the coders have pushed the
  line's last element is whole, counted as bits pushed against words
  requested in the line;
* the queue stays within one group of the stall level, at most
  ``SSM_DELAY + 4`` groups;
* a line's last group finds at most ``SSM_DELAY`` groups ahead of it and no
  other line end, so the line-end run that the release deadline covers is
  never longer, and the queue of release times never overflows (both on lines
  of at least 96 groups, unless the rate buffer held the model in the line).

The rate buffer's checker asserts that a chunk end leaves at most three lines
queued and that a chunk is complete at its release, with at most two lines
still queued, unless the rate buffer has held the model since the last
release.

The proof ``enc_balance.occupancy`` of ``make formal`` takes the last bound
as its environment. It allows any timing of the pops of ready words, lets the
model step its oldest queued element only when the FIFO holds no bit of it,
and queues at most ``SSM_DELAY + 4`` elements and two line ends. The FIFO's
capacity then follows from these rules instead of being assumed.
``enc_balance.order`` runs on a FIFO of four words, two in each bank, and
keeps the capacity as an assumption.

Throughput
~~~~~~~~~~

The throughput tests run the product geometry (every slice at
``MAX_SLICE_WIDTH``) for 16 lines with BP and ICH on. The source must find
``s_axis_tready`` high on every active cycle, the decoder lines must be
gapless, and the link runs at the exact rate from the first complete chunk.

====================================  ========================================
test                                  checks
====================================  ========================================
``throughput_*_product``              rates 128, 129, 200 and 288 (in 1/16
                                      bpp) on noise, text and a gradient, at
                                      product line timing
``throughput_*_zero_blanking``        the same with no blanking between lines
``zero_blanking_latency``             ``zero_blanking`` with the link started
                                      by the first complete chunk; latency
                                      below two line times
``rate_129_3840``                     small build: one slice row of 3840
                                      lines of 328 pixels at 129/16 bpp with
                                      no blanking; every chunk ``B(L)`` long
                                      and no link drift at the end
``link_start_first_chunk_*``          ``_12b_noise_tail``: ``MAX_SLICE_WIDTH``
                                      slices, 3 lines of 12-bit RGB at 18
                                      bpp, ``M = 32767``, ``I = 12000``,
                                      ``RC_QP`` 0x10240005, every ``RC_OFS``
                                      at -8, ``T = 1389`` on both builds,
                                      image ``noise_tail``, latency below two
                                      line times on the large build;
                                      ``_18bpp_zero_blanking``, large build:
                                      4 lines of 8-bit RGB at 18 bpp, default
                                      tables, image ``natural``, no
                                      blanking; link from the first chunk
                                      beat, no underflow
``link_start_tail_sweep_*``           7 lines of 8-bit RGB at 8 and 18 bpp,
                                      default tables, image
                                      ``tail_alternate``, at product timing
                                      and with no blanking; the same link,
                                      latency below two line times at
                                      product timing
====================================  ========================================

The ``link_start_*`` tests check every chunk and pixel as the other tests do.
Every ``link_start_*`` test passes on both builds with a least margin of one
cycle, at slice 1 of a frame's first line in the zero-blanking points.

A test that fails on the RTL is marked as a known failure, and the mark names
the one check that it waives. Every mark in the suite waives the latency
limit. The testbench checks the latency last and ends a marked test with
``RESULT KNOWN latency`` and exit status 3 only when every error came from
that check. ``make test`` then prints ``KNOWN`` and leaves the test out of the
count. Any other failure fails ``make test`` as in an unmarked test, for
example a chunk or pixel mismatch, a link underflow, overflow or overrun,
input ready low in an active line, a slow output line period, an assertion,
the watchdog, a time-out, a crash or a missing result line. A marked test that
passes prints ``PASS`` with its mark, so the mark can be removed.
``zero_blanking_latency`` is marked on both builds, and every
``throughput_*_zero_blanking`` test on the large build (with the long suite's
``*_zero_blanking_full``). Each mark carries the latency that was measured,
and the README lists the figures.

We checked once that a marked test with a forced chunk mismatch fails
``make test``. Only the stand-in encoder takes a planted fault, so the run
pairs it with the decoder RTL on the small build. Its latency of 49 line
times is the stand-in's, which sends a whole frame at once. Without the fault
the test is a known failure (``measure`` lines left out here):

.. code-block:: text

   $ make -C dv test BLOCKS=dec CONFIGS=small TESTS=zero_blanking_latency
   KNOWN small/zero_blanking_latency: latency: 49.020833 line times of 288 cycles from encoder input to decoder output, target below 2
   1 known failures, not counted below
   0 passed, 0 failed

With a data bit of the fourth encoder beat flipped (``--inject-chunk 3``,
given to the testbench through ``PLUSARGS``) it fails the target:

.. code-block:: text

   $ make -C dv test BLOCKS=dec CONFIGS=small TESTS=zero_blanking_latency \
       PLUSARGS="+verilator+rand+reset+2 +verilator+seed+7 --inject-chunk 3"
   FAIL  small/zero_blanking_latency (listed as a known failure on latency): chunk mismatch at frame 0 line 0 slice 0 beat 3: first differing byte lane 0 (chunk bits 768..775): got 0x80 expected 0x00
   0 known failures, not counted below
   0 passed, 1 failed
   make: *** [Makefile:185: test] Error 2

On the RTL and testbench of that run the 14 marked tests of ``make test``
each ended as ``KNOWN`` with the latency as their only error, at the figures
that the README lists.

The encoder's splitter checker checks its closed port only from the second
edge of reset. Checked from the first edge, it failed on some random start
states of ``make -C dv reset-seeds``.

The back half's part of the frame abort is also tested alone by
``make -C dv/unit/dec_abort test``, which ``make test-unit`` runs. It drives
the output buffers and the raster output with hundreds of aborts a seed, each
of the frame being written, and checks that an earlier frame still leaving
comes out whole with its frame end. The
real input-side abort is tested at the top level, from the decoder's ports:
``err_short_frame_mid_chunk`` starts a frame in the middle of a chunk,
``err_short_frame_line``, ``err_chunk_missing``, ``err_tlast_missing_abort``
and ``err_tkeep_extra_abort_mid_chunk`` start one after part of a frame,
``reset_encoder_mid_traffic`` leaves the decoder a short frame, and
``dec_backpressure_abort`` starts one while beats of the old frame wait in
the demux's input FIFO.

In the last two the testbench notes how far the output of the cut frame had
got at the encoder reset or the link's cut, and again when the next frame's
start beat moves into the decoder. Both come before the abort, so the beat then
offered on ``m_axis`` has left the raster output, and it and every beat before
it must match the model. Only after that point may a zero beat that differs
from the model start the fill, which must run to the line's ``tlast`` beat.
The next frame's ``tuser`` must come on the first beat of a line.

Long suite
~~~~~~~~~~

The ``make -C dv test-long`` suite holds a full product frame at product timing
(3840 lines on the large build, 2560 on the small), every throughput point at
that full height (``throughput_*_full``), ``rate_129_3840`` on the large
build, where it takes several times as long as on the small one, the same row
at product timing on both builds (``rate_129_3840_product``), 64 lines of the
product geometry with no blanking, 64 lines with backpressure, sixteen larger
random runs and every mode on wide frames. CI does not run it.

On the large build a 3,840-line test takes 50 to 55 minutes of one core, so
the whole suite needs about 20 core-hours. For release 1.2 it ran in two
parts, each on that release's RTL (the first before the ``VERSION`` value
changed): 22 tests passed in the first (``backpressure_long``, the three
``modes_*``, the sixteen ``random_long_*``, ``rate_129_3840`` and
``zero_blanking_product``), and nine ran in the second. Of those,
``full_frame`` (latency 2.047 line times, 0.184 of them the test's link
offset), ``rate_129_3840_product`` and three ``throughput_*_product_full``
points passed (latency at most 1.857), and four
``throughput_*_zero_blanking_full`` points missed two line times (2.132 to
2.183), as their short counterparts do, and are listed known failures. The
other 17 ``throughput_*_full`` points have not run. The small build's long
suite passed 47 of 47 on the same RTL less the ``VERSION`` value.

Line-end flush
~~~~~~~~~~~~~~

The flush tests measure how long the encoder takes from a slice line's last
pixels to its chunk. For every line and slice the testbench counts the cycles
from the rising edge at which the last input beat of slice ``s`` in line ``L``
moves to the edge at which the first beat of chunk ``(L, s)`` moves on
``m_axis``. The encoder's ``m_axis_tready`` is held high and the link model
takes every beat, so that beat moves in the first cycle it is offered. Each
test prints the largest and the mean figure as ``measure flush_cycles``, the
chunk with the least margin to its bound as ``measure flush_margin``, and
compares every chunk and pixel with the model as every test does.

The source runs at the engine rate (Line timing). At product timing a slice
receives ``PIXELS_PER_BEAT`` pixels a clock, so its engine still has up to
``W - W / PIXELS_PER_BEAT`` pixels to code when the last beat moves, and the
figure would be mostly that backlog. At the engine rate the figure contains:

* the input skid buffer, which costs no cycle for a beat that goes straight
  on, the splitter and the input FIFO;
* the engine's coding of the last beat's pixels at one a clock, and the
  colour transform, lookahead, decision and prediction loop of the line's last
  group;
* the substream coders and balance FIFOs;
* the mux-word model's line-end run through the ``min(G, SSM_DELAY + 1)``
  groups it holds at the line end, one group a cycle, and the release of the
  chunk at its fixed deadline;
* the rate buffer's last writes, and the chunk packer's start, rate buffer
  read with the CRC step, field stage and output register, which drives
  ``m_axis``.

The figure contains neither the link nor the decoder. A frame's first beat
waits in the input skid buffer while its bank is prepared, and the second beat,
which the source offers meanwhile, moves in the cycle after the block takes the
first.
Slice 0 of a frame's first line therefore reaches its engine
``PIXELS_PER_BEAT - 1`` cycles behind the engine rate, and its flush is longer
by that backlog.

The tests hold every chunk to the sum of the flush table in the architecture
notes (Budgets, Line-end flush), 159 cycles on the large build and 154 on the
small at ``MAX_SLICE_WIDTH``. Slice 0 of the frame's first line adds the
backlog of ``PIXELS_PER_BEAT - 1`` cycles. No row of the table depends on the
content, because the encoder releases every chunk at a fixed deadline after
its line end.

A chunk whose first beat moves before the last input beat of its slice line
fails the test, as does a chunk left unmeasured. With the stand-in encoder
(``BLOCKS=dec``) the figure is printed and the bound is not checked, because
the stand-in sends a frame's chunks only after its last beat.

===========================  ==================================================
test                         checks
===========================  ==================================================
``flush_text_8``,            8-bit RGB text at 8 or 18 bpp, every slice at
``flush_text_18``            ``MAX_SLICE_WIDTH``, BP and ICH on, 32 slice
                             lines (4 lines on the large build, 16 on the
                             small), input at the engine rate; every chunk's
                             flush within its own bound
``flush_gradient_8``,        the same on the gradient
``flush_gradient_18``
``flush_noise_8``,           the same on noise
``flush_noise_18``
``flush_noise_tail_12b_18``  the same with the registers and image of
                             ``link_start_first_chunk_12b_noise_tail``, whose
                             line-end runs ask for the most words
===========================  ==================================================

Every flush test passes on both builds in ``make test``, and every chunk's
flush equals its bound, so no content moves it. Each of the seven tests
measures a largest flush of 166 cycles (mean 159.2 over its 32 chunks) on
the large build and 155 (154.0) on the small, with a least margin of 0 at
slice 0 of the frame's first line.

Decoder input backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~

In most other tests the decoder drains its receive buffers faster than the
link fills them, so its ``s_axis_tready`` stays high inside chunks. The tests
below hold the decoder output off until the buffers are full. The chunk
demux's input FIFO then fills behind a beat that its buffer refuses, and
``s_axis_tready`` falls inside the chunk. The encoder output is always ready
and the link offers a beat in every cycle (85 % in
``dec_backpressure_random_holds``), so the chunks queue in front of the
decoder. The link model offers a refused beat again until it moves, and the
testbench fails if the beat on the port changes or drops meanwhile. Chunks and
pixels are compared with the model as in every test.

Each test counts per frame the times that ``s_axis_tready`` fell between a
chunk's first beat and its ``tlast`` beat with a beat offered. A fall right
after a frame-start beat is left out, because that beat waits for its bank.
A receive buffer holds four chunks or 256 beats. Once the buffers are full, a
buffer that holds four chunks refuses the first beat of the next one until its
oldest chunk is done, which gives about one fall per chunk. A buffer of fewer,
longer chunks refuses on its beat count and frees a beat at a time, which
gives several falls per chunk. A chunk leaves its buffer before its line is
output, so a slice's buffer holds at most the beats taken less those of the
lines already output. A fall counts only while some slice may hold a full
buffer by that bound, and a fall while none can fails every backpressure test.
The count is printed as ``input_ready_falls`` with those other falls and the
cycles in which a beat was refused, and the tests below fail if any frame has
fewer than 50. The first fill takes about seven slice lines, and the frames
are sized for at least 60 falls each on the suite's seeds. A change that
stops the buffers from filling, in the holds, the link model or the buffer
depth, then fails the test instead of passing with a handful of falls.

=================================  ============================================
test                               checks
=================================  ============================================
``dec_backpressure_long_holds``    8-bit RGB at 8 bpp on every slice at
                                   ``W = 288``, two frames of 48 lines (small
                                   build) or 24 (large), the second with BP
                                   and ICH on; the decoder output is held for
                                   3,000 cycles in every 4,000
``dec_backpressure_random_holds``  holds of 1 to 2,400 cycles after runs of 1
                                   to 800 cycles at 70 % ready, link valid
                                   85 %; 10-bit YCbCr at 16 bpp (two slices of
                                   1,280 pixels for 8 lines on the small
                                   build, where a chunk takes 80 beats, and
                                   every slice at ``W = 480`` for 16 lines on
                                   the large), then 8-bit RGB at 10 bpp on
                                   every slice at ``W = 288`` for 40 lines
                                   (small) or 16 (large)
``dec_backpressure_random_ready``  a first hold of 10,000 cycles, then the
                                   output ready in 15 % (small) or 3 %
                                   (large) of cycles, about 0.3 pixels a cycle
                                   on either build; 12-bit and 10-bit RGB at
                                   18 bpp on two slices of
                                   ``MAX_SLICE_WIDTH``, 8 lines each
``dec_backpressure_abort``         8-bit RGB at 18 bpp on two slices of
                                   ``MAX_SLICE_WIDTH``, 16 lines, whose chunks
                                   of more than 64 beats make the buffers
                                   refuse on their beat count; the output held
                                   from the start; once ready is low between
                                   two beats of frame 0 (the input FIFO full),
                                   the link ends frame 0 there and offers
                                   frame 1's start, which must wait 256 cycles
                                   with the output held before it is released
                                   at 60 % ready; the cut must fall inside a
                                   chunk and after at least the beats that
                                   fill the first receive buffer to refuse
                                   one, with no chunk released, and the FIFO
                                   and skid register behind it; when frame
                                   1's start moves, a buffer must still be
                                   possibly full by the bound above, so that
                                   the start meets a full input FIFO;
                                   ``SHORT_FRAME`` at
                                   frame 1's first pixel and in the closing
                                   reads, ``FRAME_COUNT`` 1, ``SLICE_ERR`` and
                                   ``CRC_ERR`` zero, frame 0 exact up to the
                                   line in progress at the abort, and frame 1
                                   exact (cover:
                                   ``c_dec_abort_waits_input_full``)
=================================  ============================================

At the abort the front drops the abandoned frame's records from its group FIFO
while the back end, held by the output, may not have taken the head group.
Both sides drop such a group by design (``architecture.rst``, Frame abort), so
the back end's checker ``a_grp_hold`` accepts a group dropped in the abort's
cycle or the one after it.

Link clock domain
~~~~~~~~~~~~~~~~~

A top whose port list has ``link_clk`` gets the testbench's second clock.
``dv/Makefile`` reads the port lists of ``rtl/hsr_enc.sv`` and
``rtl/hsr_dec.sv`` and compiles the bench with ``HSR_ENC_LINK_CLK`` or
``HSR_DEC_LINK_CLK``. Without either the bench runs on one clock exactly as
before, and the tests below are not listed. The stand-in of a block follows
its RTL file, so ``BLOCKS=enc`` and ``BLOCKS=dec`` run in the same mode, and
``ENC_LINK_CLK=1 DEC_LINK_CLK=1`` forces the mode for the stand-ins alone.

With two clocks the main bench runs an event scheduler. ``clk`` has a period
of 10,000 time units and ``link_clk`` a period of its own, and each event is
a rising edge of one clock or of both. Ports are driven and sampled at the
edges of their own clock, APB on ``clk``. When only one top has ``link_clk``,
its link port runs on ``link_clk`` and the other top's on ``clk``, and the
link model carries the beats across.

* A test draws its ratio and phase from its seed, from the slowest allowed
  ``link_clk`` up to ``clk``. The period is rounded to a whole number of time
  units that shares no factor with 10,000, so the ratio is never a simple
  fraction, and the phase drifts by a slow triangle wave of an eighth of a
  period that leaves the mean ratio exact.
* A test can fix the ratio: the slowest allowed (half of ``clk``, or the beat
  rate of the most demanding frame if that is higher), the product's 270 MHz
  against 480 MHz (or the slowest allowed if higher), equal clocks, or 0.6 of
  the beat rate, below the range. Fixed ratios have no drift.
* The tests of resets in traffic, ``reset_first_cycle`` and the stream-error
  tests run with ``link_clk`` on ``clk``'s edges, and each block reset drives
  ``rst_n`` and ``link_rst_n`` together, which the interface note treats as
  the reset of releases 1.1 and 1.2.
* Every block with ``link_clk`` must read ``VERSION`` 0x00020000, and
  ``STATUS.LINK_RESET`` is checked at the end of every test of the main bench.

The link model counts in cycles of the clock of the decoder's ``s_axis``. A
line time is ``T x P_clk / P_link`` link cycles, which is rarely a whole
number, so the bits delivered after ``n`` link cycles are
``floor(n x S x W x bpp_x16 x P_link / (16 x T x P_clk))``, one exact fraction
from the frame's start that never drifts. The link of a frame ends
``ceil(H x T x P_clk / P_link)`` link cycles after it starts, which
``check_link_drift`` checks. Latency is still counted in ``clk`` line times,
and the underflow, overflow and overrun checks are those of the link model
above. The link's start offset is converted to link cycles.

=====================================  =======================================
test                                   checks
=====================================  =======================================
``link_slowest_18bpp_noise``,          L1: every slice at ``MAX_SLICE_WIDTH``,
``link_slowest_18bpp_flat``            18 bpp, zero blanking, slowest allowed
                                       ``link_clk``; input ready through
                                       active lines, no link underflow
``link_back_to_back_1_slice``,         L2: the link takes every chunk beat as
``link_back_to_back_<S>_slices``       the encoder has it, one a link cycle,
                                       at the slowest allowed ``link_clk``;
                                       no ``m_axis_tvalid`` gap inside a
                                       chunk, input ready through active lines
``link_slowest_rgb12_noise``           L3: 12-bit RGB noise at 18 bpp,
                                       ``START_BITS`` from the link rate;
                                       gapless output, no ``UNDERRUN``
``link_reset_<domain>``                L4: ``rst_n`` or ``link_rst_n`` of one
                                       block alone, four edges of its clock
                                       half way through frame 0 at a drawn
                                       ratio; ports behind it closed up to the
                                       third edge after the release, an ID read
                                       set up as ``rst_n`` rises, ``LINK_RESET``
                                       within four ``clk`` cycles of
                                       ``link_rst_n`` falling, the losses of
                                       the interface note's tables, frame 1
                                       bit-exact
``link_frames_changing_slowest``,      L5: eight frames of one to ``S``
``link_frames_changing_drawn``         slices and two to eight lines back to
                                       back, each with a new configuration
``link_throughput_288_noise_<clock>``  product geometry and timing at the
                                       slowest allowed, the product and an
                                       equal ``link_clk``, as the throughput
                                       tests, latency below two line times
``link_throughput_128_text_slowest``   the same at 8 bpp on text
``link_below_range``                   one slice of 16 lines, ``link_clk`` at
                                       0.6 of the beat rate: input ready falls
                                       inside lines, chunks and pixels exact,
                                       ``UNDERRUN`` and its irq, no watchdog
=====================================  =======================================

The link of ``link_below_range`` takes a beat every link cycle as the encoder
has one. With one slice that brings about 11 bits a ``clk`` cycle against the
engine's 18, so the rate buffer fills and a started front waits. With more
slices each chunk would still arrive faster than its engine takes it, and
``UNDERRUN`` would not follow. An encoder without ``link_clk`` sends at
``clk``'s pace, so the input stall is expected only from one that has it.

In ``link_reset_encoder_rst_n`` frame 0 must end at a chunk boundary, and a
chunk of frame 0 may start only within three link cycles of the reset, while
it crosses to the link side. The interface note gives no figure for that
window.

Images
~~~~~~

The generators are part of the testbench, and ffmpeg renders its sources when
a test runs. Nothing rendered is kept in the repository.

==============  ===============================================================
image           content
==============  ===============================================================
text            dark two-colour glyph strokes on a light page
ui              flat panels with one-pixel borders and small icons
pq_text         near-black background with bright and dim strokes at PQ code
                values (scaled from 10 bits)
gradient        smooth horizontal and vertical ramps
noise           independent uniform samples
ich_thrash      forty colours cycled so none returns within 32 distinct ones
near_white      samples within a sixth of the top of the range, a quarter of
                them at the top
saturated       runs of corners of the colour cube, each sample up to an
                eighth of the range away from the corner
natural         value noise with octaves from 256 pixels down to 2 at halving
                amplitude (a 1/f spectrum), the colour channels sharing most
                of it, and a grain of a few codes
noise_tail      line 0 natural; every later line flat over the first 5/8 of
                each slice and white noise over the rest
tail_alternate  line 0 natural; every later line flat up to a tail of W/4,
                3W/8 or W/2 (changing every two lines), which is noise on odd
                lines and flat on even ones
testsrc2        ffmpeg ``testsrc2``
smptehdbars     ffmpeg ``smptehdbars``
mandelbrot      ffmpeg ``mandelbrot``
==============  ===============================================================

ffmpeg writes ``rgb24`` at 8 bits and ``gbrp10le`` or ``gbrp12le`` at 10 and
12 bits. A test whose image cannot be rendered fails. YCbCr tests convert the
generated RGB with BT.709 weights.

Corner cases
------------

* First line and first group of a slice row. ``first_line_group`` makes every
  line a first line, and every test starts each line at group 0 with the
  predicted sizes, fullness and mux-word fills at their start values.
* ICH thrash with 33 or more colours. ``ich_thrash`` cycles 40 colours so that
  every lookup misses and entry 31 is lost on every update.
* Noise at 8 bpp. The fullness must reach region 15. With the default
  thresholds this only happens on slices wider than 960 pixels (the model
  peaks near 7140 at ``W = 960`` against ``RC_TH[14] = 7200``), so
  ``noise_low_th`` lowers ``RC_TH[14]`` to reach it on the large build
  too.
* A 1/16 bpp fraction over a long slice row. ``rate_129_narrow`` (240 lines
  of 296 pixels at product timing) and ``rate_129_3840`` (3840 lines of 328
  pixels with no blanking) use one slice at 129/16 bpp, where
  ``W x bpp_x16`` is not a multiple of 16, so half a bit carries from line to
  line and the budgets alternate (at ``W = 288`` the product is a multiple of
  16 and nothing would carry). At ``W = 328`` most groups of the UI image are
  free and the fraction also reaches the fullness and the QP. Every chunk length and ``tkeep`` is compared, and the
  testbench checks independently of the model that the budgets of a slice
  row add up to ``floor(SH x W x bpp_x16 / 16)``. In every test each chunk on
  the encoder output must take ``ceil(B(L) / 256)`` beats and ``ceil(B(L) / 8)`` kept
  bytes with zero bits past ``B(L)``, where the testbench computes ``B(L)``
  from its definition. ``rate_129_3840`` also checks that the chunks of the
  row add up to exactly the bits that the link carries in 3840 line times
  (``link_drift_bits``) and that the link model, which carries the model's
  chunk lengths, ends exactly 3840 line times after its start
  (``link_drift_cycles``). On the bus a chunk shows its length in bytes only,
  so the half bit itself is seen through the bit-exact chunks and pixels of
  the row.
* Backpressure in the middle of a chunk, on both outputs. Every backpressure
  test counts the cycles in which the encoder output's ``tready`` is low, and
  those in which the link withholds ``tvalid``, between a chunk's first and
  last beat, and fails if either count is zero where its stalls are on. The
  decoder input backpressure tests count the falls of the decoder's
  ``s_axis_tready`` inside chunks and fail below 50 in a frame, and every
  backpressure test fails on a fall while no receive buffer can be full.
* A register write in the middle of a frame that must act only from the next
  frame.
* Widths that are not multiples of 3 or 16, the largest width and the
  smallest (288).

Cover points
~~~~~~~~~~~~

* Fullness region 15 reached, seen as a group QP of at least ``QP_BASE +
  RC_OFS[15]``, which no lower region can give with the default offsets
  (``noise_8bpp`` on the small build and ``noise_low_th``, checked).
* Coarse, DPCM, BP and ICH groups, counted from the model per frame and
  printed with every test.
* Stuffing bits and the least chunk padding, printed per frame.
* Clamped RGB samples in the quantization check, printed.
* Stalls in the middle of a chunk and of a line, by construction of the
  backpressure tests.
* With ``CRC_EN = 1``: a chunk's last beat held on the encoder output in each
  frame whose field crosses into the last beat or fills it alone, and on the
  decoder input in each frame of chunks over 64 beats
  (``crc_backpressure_last_beat``, checked per frame), the field at
  ``B(L) mod 256`` of 0, 1, 31, 32 and 255 (``crc_field_positions``, by
  construction), group 0 free on every line at the minimum widths
  (``crc_min_width_*``, checked), and the share of flips that still parse,
  printed by ``crc_random_flips_*`` and at least one such flip required by
  ``crc_random_flips_data``.

Coverage
~~~~~~~~

``make coverage`` builds both configurations with Verilator's line and branch
coverage and runs a selection of the ``test`` suite on each. The cover
properties of ``rtl/hsr_enc_cov.sv`` and ``rtl/hsr_dec_cov.sv`` are bound into
the blocks in this build only. Each test writes its own data file with every
instance kept apart, so that a module used by both blocks counts for each of
them, and ``dv/coverage_report.py`` reports the merged data of a build per
block.

Line and branch coverage of ``make coverage`` in this landing's CI run on
release 1.2, with every cover property hit (234 on the two builds):

.. list-table::
   :header-rows: 1

   * - build
     - block
     - lines
     - branches
   * - small
     - ``hsr_enc``
     - 96.5% (653 of 677)
     - 96.9% (835 of 862)
   * - small
     - ``hsr_dec``
     - 95.8% (572 of 597)
     - 97.1% (709 of 730)
   * - large
     - ``hsr_enc``
     - 96.3% (649 of 674)
     - 96.7% (832 of 860)
   * - large
     - ``hsr_dec``
     - 95.6% (565 of 591)
     - 96.4% (700 of 726)


The run fails when:

* a test fails other than as a known failure on its waived check, as in
  ``make test``;
* a listed test wrote no data file, or a line of the data cannot be parsed;
* a point lies outside both blocks or is of an unknown kind;
* the lines or the branches of ``hsr_enc`` or ``hsr_dec`` are below 90 %;
* a cover property was never hit;
* a block misses more lines or branches than in the run that the selection
  was taken from (``COVERAGE_MISSED``);
* a name in the test lists matches no test of the bench;
* an exclusion matches no point.

Each build runs the tests of its list in ``dv/Makefile``
(``COVERAGE_SMALL_TESTS`` and ``COVERAGE_LARGE_TESTS``). A list covers exactly
the points that the full run covers, that is every line, branch and cover
property hit there, counted as ``dv/coverage_report.py`` counts them after the
exclusions. The counters slow every test, and every small test already runs
without them in ``make test``, so the whole suite would add much time to CI
for the same figures.

``dv/coverage_select.py`` reads the per-test data of a full run and prints the
lists. It picks tests by weighted greedy set cover, with each test's wall time
as its weight, and then drops every test whose points the others also cover.
The lists were generated from the CI run on the RTL and bench of ``57eea98``.
That run took the small suite without ``rate_129_3840`` and 51 tests of the
large build, so the large list is chosen from those 51. The large build has no
data for its other tests.

=====  =========  ==========================
build  tests      test seconds in the CI run
=====  =========  ==========================
small  24 of 198  203 of 2367
large  24 of 51   1786 of 3852
=====  =========  ==========================

The seconds were measured while the other CI lanes loaded the machine, so they
rank the tests only roughly. A branch and bound search for the least total
over the same data finds 199 s and 1726 s, which is within that noise. The
eight longest runs of the lists start first (``COVERAGE_LONG_TESTS``), because
the large build's ``dec_backpressure_abort`` alone takes about as long as the
rest of the run spread over eight cores.

The lists are fitted to the RTL of that run. After an RTL change a point can
move to a test that is not listed, and the figures would drop a little
without reaching the 90 % limit. To catch this, the report fails when a block
misses more lines or branches than in that run (``COVERAGE_MISSED``, printed
by the script with the lists). When it fails, we run the whole suite with
counters and generate the lists again:

.. code-block:: sh

   make -C dv coverage COVERAGE_TESTS='small/* large/*' COVERAGE_SKIP= COVERAGE_MISSED=
   python3 dv/coverage_select.py build/tb/coverage/results/test

``COVERAGE_SKIP=`` takes ``rate_129_3840`` in as well, and ``COVERAGE_MISSED=``
turns the limit off, as it belongs to the lists. The script prints the lines
that replace those in ``dv/Makefile``.

The repairs of release 1.2 added five tests to each list by hand
(``err_short_frame_behind_output`` and its sweep, ``err_damaged_chunk_once``,
``dec_front_back_to_back`` and ``link_start_first_chunk_12b_noise_tail``) and
did not regenerate the lists from a whole run. The abort's new branches that
none of them reaches (the back end's group-only drop, the front staying on an
older frame's line, a read in the cycle of the output buffer's tail drop, and
the raster output's fill of a started line of the abandoned frame, among
``hsr_dec_back.sv``, ``hsr_dec_front.sv``, ``hsr_dec_outbuf.sv`` and
``hsr_raster_out.sv``) raised the decoder's missed branches from 21 to 24 on
the small build and from 26 to 29 on the large one, and ``COVERAGE_MISSED``
now holds those counts. Every block stays between 95.8 % and 96.9 %.

The coverage build compiles its model at ``-O1`` (``-O0`` for the code that
runs once), and its tests have a time-out of 3600 s because ``rate_129_3840``
exceeded 900 s in the coverage build.

Exclusions are listed with their reasons in ``dv/coverage_exclusions.tsv``.
Each row excludes a whole file outside the design: the two cover modules, the
two macro models that every ``fakeram7`` and ``fakeregfile`` model
instantiates (``hsr_sim_ram_sp.sv`` and ``hsr_sim_regfile.sv``) and nine of
the assertion checkers (``hsr_chunk_packer_chk.sv``, ``hsr_dec_front_chk.sv``,
``hsr_enc_chk.sv``, ``hsr_enc_ich_chk.sv``, ``hsr_enc_muxmodel_chk.sv``,
``hsr_enc_splitter_chk.sv``, ``hsr_enc_ssenc_chk.sv``, ``hsr_ich_chk.sv`` and
``hsr_rate_ctrl_chk.sv``).
``dv/coverage_report.py`` excludes nothing else. The other checkers sit in
the blocks' hierarchy, so the lines and branches of their procedural code
(the beat count of ``hsr_skid_chk.sv`` and the reset guard of
``hsr_regs_chk.sv``, for example) count in the per-block figures as design.
Every counted point that no test reaches is printed with its file and line.

Verilator never counts a function branch that ends in ``return``. The clamp
functions ``clamp_sum`` (``hsr_dec_loop``), ``clamp_comp`` (``hsr_dec_back``)
and ``clamp_sample`` (``hsr_color_inv``) return from their low and high
branches, so both branches read zero however often they are taken, and the
function's last line counts every call. The tests below make the decoder
clamp at the top and check its pixels against the model. The model counts
the samples that its reconstruction takes above the top per mode (coarse,
DPCM, BP) and per component, for pixels inside the slice only, so that the
padding pixel of a width not divisible by 3 does not count. Each test fails
unless the reconstruction, every mode named below, and for RGB the inverse
transform, went above the top at least once (``cover_top_clamp``). The two
tests at the top QP set ``QP_BASE`` to ``QP_MAX`` and every ``RC_OFS`` to 8,
so that a flat group stays at ``QP_MAX`` too, and fail if a free group is
below it.

==================================  ==========================================
test                                checks
==================================  ==========================================
``clamp_rgb8_near_white``           8-bit RGB at 8 bpp on ``near_white`` with
                                    BP and ICH on
``clamp_rgb8_saturated_qp_top``     8-bit RGB on ``saturated`` with BP and
                                    ICH on and every free group at QP 15;
                                    coarse, DPCM and BP clamped
``clamp_ycbcr8_near_white``         8-bit YCbCr at 12.5 bpp on ``near_white``
                                    with BP and ICH on; BP clamped
``clamp_rgb12_saturated``           12-bit RGB at 12.5 bpp on ``saturated``
``clamp_ycbcr12_saturated_qp_top``  12-bit YCbCr on ``saturated`` with every
                                    free group at QP 23
==================================  ==========================================

========================================  =====  =================================
cover property                            block  hit when
========================================  =====  =================================
``c_mode_dpcm`` .. ``c_mode_coarse``      enc    a group of each mode is coded
``c_fullness_region_0`` .. ``15``         enc    the rate model takes a QP from
                                                 each region
``c_forced_coarse``                       enc    the rate model forces a group
                                                 coarse
``c_stuffing``                            enc    a group carries stuffing
``c_qp_zero``, ``c_qp_top``               enc    a free group at QP 0, a group at
                                                 ``QP_MAX``
``c_rgb_8`` .. ``c_ycbcr_12``             enc    a frame of each depth and format
``c_ich_hit_0`` .. ``31``                 enc    an ICH group uses each entry
``c_ich_thrash``                          enc    a push into a full history
``c_bp_left_offset_1``, 2, 4, 5, 7, 8     enc    a BP group with offset ``o``
                                                 that starts below ``x = o``
``c_bp_left_offset_1`` .. ``9``           dec    a BP pixel below ``x = o`` with
                                                 offset ``o``
``c_enc_backpressure_mid_chunk``          enc    ``m_axis_tready`` low inside a
                                                 chunk
``c_dec_link_stall_mid_chunk``            dec    ``s_axis_tready`` low inside a
                                                 chunk
``c_dec_input_backpressure_mid_chunk``    dec    ``s_axis_tready`` low inside a
                                                 chunk on an offered beat
                                                 without ``tuser`` while the
                                                 stream is enabled, which only a
                                                 full input FIFO of the demux
                                                 causes
``c_dec_demux_input_full``                dec    the demux's input FIFO full
``c_dec_abort_waits_input_full``          dec    a frame start inside a frame
                                                 held while the demux's input
                                                 FIFO is full
``c_dec_output_stall``                    dec    ``m_axis_tready`` low
``c_*_register_write_mid_frame``          both   an APB write while a frame is
                                                 open
``c_*_config_refused``                    both   a frame start refused its
                                                 configuration
``c_enc_error_short_line`` ..             enc    ``SHORT_LINE``, ``LONG_LINE``,
                                                 ``EARLY_SOF``, ``EXTRA_LINES``
                                                 set (short line, long line,
                                                 early SOF, extra lines)
``c_dec_error_chunk_length``              dec    a damaged chunk
``c_dec_error_tlast_early`` ..            dec    each kind of damaged chunk:
                                                 ``tlast`` early or missing,
                                                 ``tkeep`` extra or with a hole
``c_dec_error_substream``                 dec    a syntax error in the front end
``c_dec_error_back_end``                  dec    an ICH index error in the back
                                                 end
``c_dec_error_early_sof``                 dec    ``SHORT_FRAME`` set
``c_dec_error_stray_beat``                dec    ``EXTRA_CHUNKS`` set
``c_crc_on``, ``c_crc_off``               enc    a frame with each value of
                                                 ``CRC_EN``
``c_crc_field_one_beat``                  enc    the field within a chunk's
                                                 last beat
``c_crc_field_two_beats``                 enc    the field across a chunk's
                                                 last two beats
``c_crc_backpressure_last_beat``          enc    ``m_axis_tready`` low on the
                                                 last beat of a chunk that
                                                 carries the field
``c_dec_crc_en_0``, ``c_dec_crc_en_1``    dec    a frame with each value of
                                                 ``CRC_EN``
``c_dec_crc_pass``                        dec    a chunk whose CRC is checked and
                                                 matches
``c_dec_crc_fail``                        dec    ``CRC_ERR`` set
``c_dec_crc_fail_row_last``               dec    a CRC failure in a slice row's
                                                 last line
``c_dec_crc_fail_syntax``                 dec    a CRC failure and a syntax error
                                                 of one slice within 4,096 cycles
``c_dec_crc_framing_unchecked``           dec    a chunk with ``CRC_EN = 1`` and a
                                                 ``tlast`` or ``tkeep`` error,
                                                 not checked
``c_dec_crc_cut_unchecked``               dec    a chunk with ``CRC_EN = 1`` cut
                                                 by a frame start, not checked
``c_dec_underrun``                        dec    the raster output waited for an
                                                 unwritten word (``UNDERRUN``)
``c_*_reset_mid_frame``                   both   ``rst_n`` low while a frame was
                                                 open
========================================  =====  =================================

The encoder never sends BP offsets 3, 6 and 9 at the left edge. There each of
them predicts the same pixels as the next smaller offset, and the ranking takes
the smallest offset on a tie. ``bp_left_edge_offsets`` gives them to the
decoder. A block's cover module sees only its own reset, so the reset points
are reached alone by the tests that reset one block (``reset_*_mid_traffic``
and ``err_reset_*_alone``).

Targets and measurements
------------------------

Each test prints its measurements with the make target that ran it.

========================  ========================================  ===============
measurement               how                                       make target
========================  ========================================  ===============
input ready duty          beats accepted over the cycles with       ``test``
                          ``tvalid`` high, during active lines
decoder output rate       pixels of a line over the cycles from     ``test``
                          its first to its last beat
latency                   first input beat of a line to its first   ``test``
                          output beat, in line times
link buffer peak          largest number of bits sent by the        ``test``
                          encoder and not yet by the link
flush                     last input beat of a slice line to the    ``test``
                          first beat of its chunk, in cycles
link drift                bits and cycles by which a frame's        ``test``
                          chunks and the link model depart from
                          the exact rate (``rate_129_3840``)
RGB PSNR                  own computation and ffmpeg's ``psnr``     ``quality``
                          filter on the raw source and decoded
                          images, which must agree within 0.01 dB
line and branch coverage  Verilator ``--coverage-line`` over a      ``coverage``
                          selection of the ``test`` suite, merged
                          and annotated
========================  ========================================  ===============

Throughput and latency only mean something in tests without backpressure, and
are not printed for the others. The targets are checked in ``product_line``:

* input ready high in every cycle of an active line, apart from the hold while
  a frame's bank is loaded. The frame-start beat is taken into the input skid
  buffer at once and held there, so the hold falls on the frame's second beat;
* ``PIXELS_PER_BEAT`` decoder output pixels per clock from the first to the
  last beat of every line;
* a latency below two line times.

The throughput tests (``throughput_*``) check all three targets, and also
that the link model carried every frame at the exact rate without underflow,
overflow or overrun. The line time of the latency is the source's line period,
which with zero blanking is the active line alone. ``zero_blanking_latency``
checks the latency on narrow slices with no blanking.

Sustained throughput is checked in ``zero_blanking``, in the throughput tests
(and ``zero_blanking_product`` in the long suite): the mean time between the
starts of decoder output lines must not exceed the source line time, or the
decoder falls behind the link by the difference on every line. Every test
prints that period as ``output_line_period``.

The other tests print the same figures without a limit. Their lines are short
and their blanking is often zero, so the figures are not the product's.

Running
-------

========================================  ====================================
command                                   does
========================================  ====================================
``make -C dv test``                       builds both configurations and runs
                                          the ``test`` suite
``make -C dv test-long``                  the long suite
``make -C dv quality``                    PSNR of every image at four rates on
                                          product-wide frames of 16 lines,
                                          every mode enabled, and of text,
                                          testsrc2 and mandelbrot at 8 bpp
                                          for slice widths from 288 to 960
``make -C dv coverage``                   a selection of the ``test`` suite
                                          with coverage on both builds
                                          (``COVERAGE_TESTS``)
``make -C dv selftest``                   the testbench against its
                                          stand-ins, clean and with planted
                                          faults
``make -C dv reset-seeds``                ``basic_rgb8`` and
                                          ``reset_first_cycle`` once for each
                                          of 16 random-reset seeds
                                          (``RESET_SEEDS``)
``make -C dv flip-seeds``                 the bit-flip tests once for each
                                          of 20 case seeds (``FLIP_SEEDS``),
                                          each seed moving the flipped bits,
                                          the slice, the stalls and the images
``make -C dv soak``                       the random, bit-flip and stall
                                          tests once for each of
                                          ``SOAK_SEEDS``, each seed drawing
                                          the random tests' configurations
                                          and moving the images, stalls,
                                          flipped bits and the random-reset
                                          start state (``SOAK_SUITE=long``
                                          for the long suite's random tests)
``make -C dv test FRONTEND=simulator``    the same tests through the
                                          simulator's front end
``make -C dv test BLOCKS=dec``            the decoder RTL with a stand-in
                                          encoder (``BLOCKS=enc`` the reverse)
``make -C dv/unit/cdc xstart``            both crossing wrappers in four-state
                                          logic from unknown flops, in four
                                          cases (write or read clock the
                                          slower, 2.0 and 3.1 ns, and either
                                          reset released late): 20 values
                                          each way arrive once, in order and
                                          unchanged within 2 us, every
                                          ``*_peer_in_reset`` falls and the
                                          ready rises, and every control
                                          output is known at every edge of
                                          its own clock after reset (a data
                                          output while its valid is high).
                                          ``make test`` runs it on the RTL,
                                          and ``make gate-cdc`` (in
                                          ``make gate``) on the wrappers'
                                          synthesis netlists
========================================  ====================================

For triage, ``hsr_tb --trace`` prints the cycle of every line start, chunk
completion and link event, and in the flush tests every chunk's flush.
``--first-frame N`` drops the frames of a test before frame ``N``, and
``--seed N`` runs a test with case seed ``N`` in place of its own (the image
seeds move by the same amount, and a random test draws its configurations from
``N``). ``--stop-at-error`` ends a test at its first error instead of running
on to show what follows.

Builds go to ``build/tb``. ``JOBS`` sets how many tests run at once (2 by
default), ``SEED`` the random-reset seed and ``CONFIGS`` the builds. A test
that fails prints its first difference as a case: build, configuration, seed,
and the first differing chunk word (frame, line, slice, beat, byte lane,
expected, got) or sample (frame, line, slice, position, expected, got). Its
full log is in ``build/tb/<front end>/results/<suite>/<build>/<test>/log``.

A test that runs longer than 900 s (``TEST_TIMEOUT``) fails. The tests of
``LONG_TESTS`` start first, in the order of that list, and have 1800 s
(``LONG_TEST_TIMEOUT``). ``rate_129_3840`` took 719 s beside the other CI
lanes, which left too little margin under 900 s. A time-out only guards
against a hung simulation, because the bench's cycle watchdog ends a test that
stops making progress.

CI time
~~~~~~~

On release 1.1's RTL ``bash .ci/run`` took 2,523 s on a clean clone, with the
test lane at 2,506 s, against the half hour that CI aims at. That run already
verilated the encoder once per build, let each mutant read its copy of
``rtl/`` by relative paths so that the compiler cache serves the C++ that its
line does not reach, and ran as many coverage tests at a time as there are
cores. Three further changes brought the time down:

* Seven proofs moved to faster solvers with the same properties, depths and
  sizes, which took ``make formal`` from 519 to 195 CPU s.
* Coverage runs the chosen lists (Coverage), 1,989 instead of 6,219 test
  seconds, and the mutant rows share three baselines (Mutants), which took an
  intermediate version of the table from 4,610 to 3,212 CPU s.
* The large build's test models verilate the slice engines as hierarchical
  blocks (Models below), which made its tests about 10% faster.

The time of the current run is in the README.

Models
~~~~~~

Each block is verilated into a C++ model of its own, and ``hsr_tb`` links the
two models of its configuration. In the test models of the large build the
largest units of the slice engines are verilated as hierarchical blocks,
listed in ``dv/hier_blocks.vlt``:

* ``hsr_enc_core``, the encoder's coding core;
* ``hsr_dec_wordq``, ``hsr_dec_funnel`` and ``hsr_dec_parse`` in the decoder
  front;
* ``hsr_dec_back``, the decoder's back end.

Verilator builds such a unit once for each set of its parameters, as a library
that all its instances share, where a flat model holds an inlined copy for
every instance. The top model reaches each instance through a wrapper with the
unit's ports. The figures below were measured with each model built alone by
its target in ``dv/Makefile`` (``make -C dv build``), two compile jobs and no
compiler cache, on a machine shared with other work:

=================  ==========  ==========  ==========  ============
large build model  C++ flat    C++ blocks  CPU s flat  CPU s blocks
=================  ==========  ==========  ==========  ============
encoder            208 MB      32 MB       858         149
decoder            44 MB       22 MB       222         140
=================  ==========  ==========  ==========  ============

The large build's tests also run faster through the blocks. Its part of
``make -C dv test`` took 912 test seconds against 1,036 with flat models, in
two runs one after the other, with the same results and ``measure`` lines.
Run side by side, ``rate_129_narrow`` took 46 against 53 CPU s.

The small build stays flat. With two engines its models gain less (flat
against blocks: encoder 164 and 91 CPU s, decoder 62 and 65), and its tests
ran about 15% slower through the wrappers (``rate_129_3840`` 126 and
145 CPU s).

The coverage models stay flat in both builds. With blocks, the large
encoder's coverage model compiled in 113 CPU s against 405, but after a short
run the counters inside the blocks read in the billions, so every point there
counted as hit, and each wrapper added points of its own. The coverage
figures would then no longer be those of the design.

Note the following about these models:

* Every unit in the list has parameters. Verilator 5.052 inlines a
  parameterized block again in the final verilation of the top unless it is
  given a file of hierarchical parameters, so ``dv/Makefile`` passes an empty
  one (``/dev/null``). Without it the models come out flat, with no error.
* A block creates its model at the first evaluation of the top, and Verilator
  refuses that after time zero. The bench therefore evaluates both tops once
  at time zero before it moves the time.
* The libraries share the bench's ``VerilatedContext``. An assertion inside
  a block counts as a simulator error of the test, and ``+verilator+seed``
  sets the random start values inside the blocks as well. A seed gives other
  start values than in a flat model, because each value is drawn from the
  seed, the instance and the variable's name inside its model.
* No signal inside a block can be reached from above it or traced. The bench
  reads only the ports of the tops.
* ``HIER_CONFIGS`` names the configurations whose test models are built this
  way (``large`` by default), and ``HIER_CONFIGS=`` builds every model flat.
  The simulator's front end (``FRONTEND=simulator``) always builds flat models.
  A model is not rebuilt when only ``HIER_CONFIGS`` changes, so its folder
  must be removed first.

Proof results
~~~~~~~~~~~~~

Each run of ``make formal`` with its engine and depth. The wall times come
from the previous landing's CI run on an idle machine, beside the other
lanes, on the RTL of release 1.2 less its ``VERSION`` value. A run fails past
2,700 s, and every run passed again in this landing's CI run. The five
clock-crossing runs are timed on the RTL and harnesses of this landing's reset
repair of the wrappers, each run alone with ``make formal.RUN`` on a machine
loaded by other jobs.

.. list-table::
   :header-rows: 1

   * - run
     - unit and property
     - engine
     - depth
     - result
   * - ``rate_ctrl.coarse``
     - ``hsr_rate_ctrl``: exact slice budget, ``0 <= F <= M``, every decision by the coarse rule
     - k-induction
     - unbounded
     - pass (43 s)
   * - ``rate_ctrl.free``
     - the same with free groups possible
     - k-induction
     - unbounded
     - pass (44 s)
   * - ``enc_balance.occupancy``
     - ``hsr_enc_balance``: no overflow or underflow at its 192 words, any RAM data
     - k-induction
     - unbounded
     - pass (72 s)
   * - ``enc_balance.order``
     - ``hsr_enc_balance``: bits in order, zero padding
     - smtbmc (bitwuzla)
     - 12
     - pass (83 s)
   * - ``ich.history``
     - ``hsr_ich``: valid entries distinct, move to front, with the induction invariants
     - smtbmc
     - 12
     - pass (45 s)
   * - ``ich.history_small``
     - the same at 8 entries of 6-bit pixels
     - k-induction (bitwuzla), depth 3
     - unbounded
     - pass (4 s)
   * - ``ich.order``
     - ``hsr_ich``: pending pixels applied in order
     - k-induction
     - unbounded
     - pass (8 s)
   * - ``ich.lag``
     - ``hsr_ich``: lookups see the history of group ``n - 3``
     - smtbmc
     - 12
     - pass (14 s)
   * - ``enc_ich.history``
     - ``hsr_enc_ich``: valid entries distinct and filled from entry 0, move to front, clear, with the induction invariants
     - k-induction (bitwuzla), depth 3
     - unbounded
     - pass (936 s)
   * - ``enc_ich.history_small``
     - the same at 8 entries of 6-bit pixels
     - k-induction (bitwuzla)
     - unbounded
     - pass (3 s)
   * - ``enc_ich.order``
     - ``hsr_enc_ich``: pushed pixels applied in push order
     - k-induction
     - unbounded
     - pass (5 s)
   * - ``enc_ich.lag``
     - ``hsr_enc_ich``: copy ``c`` of a slice row holds exactly groups 0 to ``c - 3``, equal to a reference with its own queue
     - smtbmc (bitwuzla)
     - 12
     - pass (32 s)
   * - ``fifo.depth3``, ``fifo.depth4``
     - ``hsr_fifo``: count, flags, order
     - k-induction
     - unbounded
     - pass (1 s, 2 s)
   * - ``enc_ratebuf``
     - ``hsr_enc_ratebuf``: lines held within the macro's words, no read of an unwritten line, room for the descriptor at a chunk end, the write queue within its four lines
     - k-induction
     - unbounded
     - pass (23 s)
   * - ``dec_rxbuf.head``
     - ``hsr_dec_rxbuf``: the head descriptor's copy equals its entry in every field, with the padding and damaged-flag forwarding
     - k-induction
     - unbounded
     - pass (3 s)
   * - ``dec_rxbuf.bound``
     - ``hsr_dec_rxbuf``: beats held within the macros' 256 words, every head read and read-ahead of a written beat
     - k-induction (bitwuzla)
     - unbounded
     - pass (12 s)
   * - ``dec_rxbuf.full``
     - ``hsr_dec_rxbuf``: a full buffer is reached under the same assumptions (witness)
     - abc bmc3
     - 264
     - pass (12 s)
   * - ``crc_step``
     - ``hsr_crc_step``: the 256-bit step equals 256 serial one-bit steps, on every unit input and zero (both sides are linear)
     - smtbmc
     - combinational
     - pass (14 s)
   * - ``cdc_fifo.prove``
     - ``hsr_cdc_fifo`` with two free clocks and resets, each alone: every entry read once and never before it is written, no overflow or underflow, nothing offered while a half or its peer is in reset, each half's outputs unchanged between its own clock edges
     - abc pdr
     - unbounded
     - pass (427 s)
   * - ``cdc_fifo.order``
     - the same harness: every entry read in the order written
     - abc bmc3
     - 58
     - pass (237 s)
   * - ``cdc_fifo.cover``
     - the FIFO fills and its read pointer wraps (witness)
     - smtbmc
     - 100
     - pass (49 s)
   * - ``cdc_handshake.prove``
     - ``hsr_cdc_handshake``: one value open at a time, each delivered once and unchanged, the source register still until captured
     - abc pdr
     - unbounded
     - pass (45 s)
   * - ``cdc_handshake.cover``
     - a second value completes after the first (witness)
     - smtbmc
     - 100
     - pass (260 s)

Rate model and buffer proofs
----------------------------

The two rate-model proofs (``rate_ctrl.coarse`` and ``rate_ctrl.free``) run
on the registered drain stage. Their induction rests on invariants that tie
each registered term to its direct form, each stage to the group it holds,
and each decision to the coarse rule of ``rate_control.rst`` evaluated on the
unit's own fullness. They run only at widths below the minimum slice width,
where a line has four groups and the ramp never resets.

The receive buffer's proofs assume that every chunk is one slice line of
``B(L)`` bits in ``ceil(B(L) / 256)`` beats with ``1 <= B(L) <= 23040``, the
rate model's line budget, which ties the buffer's bound to the rate model.
Each bank's ``CRC_EN`` is free and may change at any cycle, and a chunk of a
bank with ``CRC_EN`` set has ``B(L) > 32``, so its end ``B(L) - 32`` is
positive. A frame abort drops the chunk in reception. The chunks of a frame
share its parity, the first chunk after an abort starts a frame, and the older
chunks that an abort keeps have all their beats written, as the demux's input
FIFO ensures. ``dec_rxbuf.full`` is a witness that the bound is reached under
those assumptions, and passes only when it finds the full buffer.

The rate buffer's proof (``enc_ratebuf``) assumes that a chunk stays open at
least four cycles, which every slice line of the minimum width exceeds.

Colour-history proofs
---------------------

The two colour histories are proved alone by ``make formal``, with free
pushes, clears and group starts or copies. The decoder's ``hsr_ich`` keeps its
runs ``ich.history``, ``ich.history_small``, ``ich.order`` and ``ich.lag``.
The encoder's ``hsr_enc_ich`` runs the same four properties under its release
rule, in ``formal/hsr_enc_ich.sby``:

=========================  ================================================  ==================  =========
run                        property                                          engine              depth
=========================  ================================================  ==================  =========
``enc_ich.history``        valid entries distinct and filled from entry 0,   k-induction         3
                           an applied pixel is entry 0, a clear empties the  (bitwuzla)
                           history, with the registered matches and queue
                           head as invariants
``enc_ich.history_small``  the same at 8 entries of 6-bit pixels             k-induction         3
                                                                             (bitwuzla)
``enc_ich.order``          pushed pixels are applied in push order           k-induction         4
                                                                             (boolector)
``enc_ich.lag``            copy ``c`` after a clear holds exactly the        smtbmc (bitwuzla)   12
                           pixels of groups 0 to ``c - 3``, and its entries
                           equal those of a reference with its own queue
                           and a direct move to front
=========================  ================================================  ==================  =========

``ich.history`` is bounded at 12 cycles, because its induction step at full
size did not finish in 6 minutes. ``ich.history_small`` proves the same
property unbounded on a package with 8 entries of 6-bit pixels in place of
the 32 entries of 38 bits. Unlike ``ich.history``, the full-size run of the
encoder's history closes by induction. The harness assumes what the match
guarantees: a copy waits until every released pixel has been applied, and the
queue of eight pixels is never overrun. In simulation ``hsr_enc_ich_chk`` asserts both, and states the four
properties again as concurrent assertions (``a_distinct``,
``a_valid_prefix``, ``a_applied_front``, ``a_cleared_empty``, ``a_order``
against a queue model with pointers of its own, and ``a_copy_lag`` on counts
since the clear). ``hsr_enc_ich_match_chk`` asserts the order of copies,
results and decisions, and checks each decision and pick against the
threshold and selection rules on the group's own pixels and copy. We checked
that ``enc_ich.lag`` fails at its fourth step when the second copy of a row
already releases a group.

Clock-crossing proofs
---------------------

The asynchronous FIFO and the handshake wrapper are proved with two clocks in
``make formal``. SymbiYosys runs with ``multiclock on``, so both clocks and
both resets are free inputs of the proof and may change at any step, at any
rate and phase. Each harness starts with both halves in reset and holds each
reset, from every fall, until the other clock has risen three times, the rule
of Architecture, Clocks and resets. Either reset may then rise, and fall again,
at any time, alone and in the middle of traffic. The flops without reset start
at any value. The harness counts the values taken and delivered since
each half last cleared its side of the crossing, and each half clears only
while the other is idle, so a value written before a reset and read after both
halves have cleared fails the proof. The outputs of each half are sampled at
the falling edge of its clock and must be unchanged at the next rising edge
unless the half's own reset was asserted in between.

The rule on the resets is needed. With each reset held for one edge of the
other clock, ``cdc_handshake.prove`` fails ``a_deliver_once`` and
``a_one_open`` at step 42, because the answer to a request that a reset dropped
is taken for the next request. With two edges it passes, and the rule keeps a
third for a synchronizer that resolves an edge late.

=======================  ====================================================  ============  ==========
run                      property                                              engine        depth
=======================  ====================================================  ============  ==========
``cdc_fifo.prove``       ``hsr_cdc_fifo``, 4 entries of 2 bits: the entry      abc pdr       unbounded
                         written at any position is read at that position
                         and once, nothing is read before it is written, the
                         storage never holds more than 4 entries, no write
                         when full, no read when empty, a pointer cleared
                         only while the other half is idle, nothing offered
                         while a half is not live, and each half's outputs
                         unchanged between its own clock edges
``cdc_fifo.order``       ``a_order`` of the harness above: the entry read at    abc bmc3      58
                         each position is the one written there
``cdc_fifo.cover``       the FIFO fills, its read pointer wraps, and an        smtbmc        100
                         entry is read after a reset of the write side alone
                         (witness)
``cdc_handshake.prove``  ``hsr_cdc_handshake``, 2 bits: at most one value      abc pdr       unbounded
                         open, each value delivered once and unchanged,
                         ``src_done`` only after delivery, the source
                         register still from the request to its capture, a
                         toggle cleared only while the other half is idle,
                         nothing taken or delivered while a half is not live,
                         and each half's outputs unchanged between its own
                         clock edges
``cdc_handshake.cover``  a second value completes after the first, and a       smtbmc        100
                         value is delivered after a reset of the source alone
                         (witness)
=======================  ====================================================  ============  ==========

The unbounded run of ``cdc_fifo.prove`` proves every property of the FIFO's
harness but ``a_order``, which it left undecided after 2,700 s. ``a_order``
is therefore checked by ``cdc_fifo.order``, a bounded run of 58 steps, which
``cdc_fifo.cover`` shows reach a full FIFO (step 40) and a pointer wrap (step
49). The unit bench ``dv/unit/cdc`` checks the order of every entry.

Nothing lost is shown for what is delivered. A value that the source still
holds when the other clock stops is not delivered, and no liveness property
is proved. Delivery of every value written is checked by the unit bench
``dv/unit/cdc``, which drains both FIFOs and both handshakes at its end.

Each proof was shown to catch a planted fault. The fault was applied to a copy
of the RTL and the proof run on it:

===============================================  =======================  ===============================
planted fault                                    run                      result
===============================================  =======================  ===============================
the FIFO's read register also reset by           ``cdc_fifo.prove``       fails
``wr_rst_n``                                                              ``a_read_outputs_at_edges``,
                                                                          step 44
the write pointer never cleared                  ``cdc_fifo.prove``       fails ``a_no_read_empty``,
                                                                          step 39
the acknowledge never cleared                    ``cdc_handshake.prove``  fails ``a_done_after_delivery``
                                                                          and ``a_idle_delivered``,
                                                                          step 47
the source's busy and done flags also reset      ``cdc_handshake.prove``  fails ``a_idle_delivered`` and
by ``dst_rst_n``                                                          ``a_one_open``, step 47
===============================================  =======================  ===============================

Three changes to the agreement pass ``cdc_handshake.prove``, because a reset
that is held for three edges of the other clock already lets the other half
see the dropped request and answer before the half leaves reset: a request
that rises while the answer is still seen high, a request set rather than
cleared by a reset (M93), and synchronizers of the other half's request and
answer that are reset with their own half. The first failed the proof before
the reset rule. The RTL keeps the four-phase rule and the reset values as
``architecture.rst`` states them, and the checkers of the wrappers assert that
a half's request and answer are low while it is in reset.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 73 deliberate test bugs, ``M01``
to ``M93`` less the twenty rows retired because their lines are gone. ``M39``
to ``M50`` were drawn on the chunk CRC's lines, ``M52`` to ``M64`` and ``M86``
to ``M93`` on the clock-crossing wrappers, ``M65`` to ``M75`` on the encoder's
colour history and its match, and ``M79`` to ``M85`` on the repairs of
release 1.2.
Each row is a one-line fault that is applied only to a copy of ``rtl/`` and run
against the test that the row names. A row is done when that test fails on the
copy, when the mutant is proved equivalent to the original, or when it is
waived with a reason. At most two rows may be waived, and two are (M20 and
M49). Of the 73 rows, 64 are killed and 7 are proved equivalent.

==========  ==============================================================
column      holds
==========  ==============================================================
id          ``M01`` upwards, never reused
unit        the part of the design whose share of the table holds the row
kind        ``control`` or ``data``, as the draw classed the line
file        the mutated file
line        the line number at the draw or the last re-anchor
occurrence  ``k/n``, the row standing on the ``k``-th of the ``n`` lines
            whose code reads ``old``
old         the line's code as drawn, without its comment
new         the same code with one operator changed
test        the command that must fail, with ``{rtl}`` for the copy and
            ``{build}`` for the row's build folder
result      the last recorded outcome, or the proof or the waiver
==========  ==============================================================

Rows are drawn by ``dv/mutants/draw.py``. It takes a unit's files, picks lines
with ``shuf`` from a seeded random source, half of them control lines, and
applies one operator from a fixed list, chosen by the line number. Each draw is
kept as a ``# draw`` comment above the table. A row leaves the table only when
its mutant does not build or its line is gone. It then stays as a ``# retired``
comment that names the rows drawn in its place, in the same unit and of the
same kind. M07, M14 to M17 and M24 to M26 left this way when their lines were
rewritten, and M31 to M38 replaced them. These rows keep off the lines that
other work was changing at the time: the decoder front rows are in the word
queue and the substream decoder, not in the receive buffer or the error paths,
and the encoder core rows are in the lookahead and the loop, not in the
colour-history match or the decision. M03 left when the registered APB
responses removed the completer's reset guard, and M51, killed by
``reset_first_cycle``, replaced it. M21 left when the colour-history
match became one unit, and M65 replaced it. M66 to M75 were drawn on the new
lines of ``hsr_enc_ich`` and ``hsr_enc_ich_match``, about one row for 30 lines.
The skip pattern of both draws leaves out the loop headers, whose mutant only
runs a loop one place past its array, and the lines kept from the match
before.

M08, M09 and M11 left when the mux-word model came to step one group a cycle
and the rate buffer's write queue was rewritten with it. M76 to M78 replaced
them, M78 on the splitter, the other file of its unit. When each half of a
clock-crossing wrapper came to be reset by its own reset alone, M52, M55, M58
to M61 and M64 left, and M86 to M92 replaced them, drawn on the wrappers and
``hsr_cdc_half_reset``. The FIFO's read half and the handshake's destination
half each kept one of their two reset guards. A row stands on the ``k``-th
line of its text, so M57 and M53 now stand on the guard that is left, and M52
and M55 left. M87 lets a half start once its own request has been answered,
before the other half's answer falls, and it passed the unit bench at first.
The bench now checks at every edge of a half that the half is out of
peer-in-reset only while the other half's answer is low, as the four-phase
agreement requires, and that check kills M87. M93 was drawn with a seed of its
own on the lines that reset the agreement's request and answer, and runs the
four-state start bench (``make -C dv/unit/cdc xstart``). It sets the request
at a reset instead of clearing it. That passed the bench, the unit bench and
``cdc_handshake.prove`` (Clock-crossing proofs), and the checkers' assertion
that a half's request and answer are low in reset kills it.

M79 to M85 were drawn with seeds of their own on the logic repaired in
release 1.2. M79 to M81 are on the line-end run and the release deadline
(``hsr_enc_muxmodel``, ``hsr_enc_balance`` and ``hsr_enc_ratebuf``) and run
the flush and first-chunk link tests. M82 to M84 are on the decoder's frame
abort, drawn only from lines of the receive buffer, output buffer, raster
output and decoder back end that name an abort, a drop or a frame's parity,
and they run the short-frame and abort tests. M85 is on the demultiplexer's
framing report and its stream gate and runs the framing error tests. All seven
are killed, but six of them by ``basic_rgb8``, the first test of each list, so
they show that the repaired lines are reached rather than that the new tests
are needed.

``make mutants`` runs an anchor check, then ``dv/mutants/run.py`` and the proofs:

* ``dv/mutants/anchors.py`` resolves every row first. A row is found by its
  text and its occurrence, so a line shifted by an edit elsewhere in the file
  needs no re-anchor and is only reported as moved. The check fails on a row
  whose occurrence no longer exists, and on a row that moved in a file that
  now holds another number of lines with its text, because a copy added or
  removed above it would move the row to another copy. Once such a row is
  checked by hand, ``run.py --reanchor`` records its line and count again.
  ``anchors.py --strict`` fails on every moved row as well, for a dry run
  after a change to the table's format.
* ``run.py`` then treats a row whose occurrence is gone as stale, which fails
  the target, because it no longer tests anything.
* Each test command must pass on an unmodified copy, or its rows count as
  untested and fail. The top-level commands differ only in their tests, so
  each pairing of blocks in RTL (``enc``, ``dec`` or ``both``) builds one
  bench on the unmodified copy and runs the union of its commands' tests once.
  A command passes when all of its own tests pass. A unit-bench command runs
  as it stands.
* A mutant that does not lint, compile or link fails the target, because every
  row left in the table is expected to build.
* A unit-bench row builds only the bench it names (``run-rate``,
  ``run-linebuf`` and ``run-core`` build one bench of ``dv/unit/enc_core``
  each). A top-level row runs ``dv/mutants/toplevel.sh``, which builds the
  small configuration of the top testbench with only the block that holds the
  mutated file, the model-based stand-in on the other side, and compiles the
  verilated model without optimization. The model is flat
  (``HIER_CONFIGS=``), because the reuse of the compiler cache between rows
  was measured on flat models. A test that needs both blocks in RTL
  (``reset_first_cycle``) builds both. The packer's CRC rows M39 and M40 also
  build both, because ``crc_field_positions`` fails against the stand-in
  decoder. The stand-in outputs a frame only after its last chunk has arrived,
  so in that test it still holds pixels of frame 2 when frame 4 starts, which
  the bench rejects as a reuse of that frame's bank.
* A top-level row starts from a copy of its pairing's baseline, the copy of
  ``rtl/`` and the bench's build folder, with the file times kept. The mutated
  file is then the only source newer than the build. In ``dv/Makefile`` a
  block's model depends only on its own file list, ``rtl/macro_models.f``, the
  files these name and the files those include, so make verilates again only
  the block that holds the mutated line, or both blocks when the file is in
  both lists (M51), and relinks the bench. Each row's ``build.log`` shows
  which blocks were verilated.
* ``toplevel.sh`` verilates its copy from the folder above it, reading the
  sources as ``rtl/...`` (``RTL_PATHS=relative`` in ``dv/Makefile``), and so
  do the encoder core and decoder front benches (``dv/unit/rtl_home.mk``).
  The generated C++ then names no build folder, so a row compiles only the
  files that its line reaches and finds the rest in the compiler cache. The
  bench's main file is compiled from its own folder for the same reason. The
  encoder core benches split their model into 16 files (``--output-groups``),
  because with Verilator's default of one file per build job every row
  compiled half of the model again.
* The three benches are built first, the one with both blocks after the other
  two, so that it finds their compiles in the cache. A top-level row starts
  once its pairing's bench is built, beside the baseline's tests, and each
  unit-bench row once its own baseline has passed. A row whose baseline
  failed is not run. Ready jobs start longest first.
* A mutant is killed when its test fails: a difference from the model, a
  checker assertion or a bench's cycle watchdog. ``toplevel.sh`` runs the
  bench with ``--stop-at-error``, which ends a test at its first error,
  because the rest of a failing run only describes the fault. The wall-clock
  limit of 30 minutes per test is only a guard, and reaching it fails the
  target.
* A row marked ``equivalent`` is proved again by ``dv/mutants/equiv.py`` from
  ``dv/mutants/equiv/<id>.eqy`` (gold against gate, with the unmutated
  submodules read as black boxes) or ``<id>.sby`` (a miter of both copies).
  The proofs run beside the mutant runs.

A miter starts both copies from the same state, the flops without reset
included, and proves by unbounded k-induction that their outputs and flops stay
equal. Where the difference is unreachable only because of what the unit's
neighbours do, the miter assumes exactly that and no more, and the row says so:

* M50 assumes the demux's chunk-size bound, ``1 <= B(L) <= 23040`` and so at most
  90 beats a chunk. The two compares differ only at beat 255. The induction
  needs the invariant that ties the buffer's beat count to the beats still to
  come, and fails without it.
* M06 assumes that the rate model's configuration is one the configuration
  check accepts, from each line start until the drain of the line's last group,
  which is the only window in which the T1 sign check is written. The miter
  takes the check's ``M >= I + X`` and ``I >= f + c`` and a floor of 141 bits
  on ``f``, the flush words of the three substreams that the derived ``f``
  always holds. Then ``M - X >= 159`` while ``d(n) < 128``, so neither
  ``M - X + d(n)`` nor the mutant's ``M - X - d(n)`` is negative. The check's
  limits alone are not enough, because with the floor removed the port
  comparison fails at step 7 of a bounded run.
* M48 assumes that a bank's ``CRC_EN`` holds while its frame runs. The flag
  differs only until the first beat with ``CRC_EN`` leaves the input FIFO, and
  that beat is shown to open a chunk. Without the assumption a bounded run finds
  a counterexample to the invariant within seven cycles.
* A RAM array or the CRC step can be cut to zero in both copies
  (``formal/*_cut.sv``) when the mutated line does not feed it. The CRC step
  cut in M48 still leaves the check's enable and the received field free, so a
  difference in the enable would reach ``crc_fail``.

M49 is waived. It changes only the front's check for a word past the chunk's
end, and the decoder's rate model keeps every request within
``B(L) - 32`` on an accepted configuration, whatever the chunk holds. A test
cannot reach that check, and equivalence needs a proof over the front and the
rate control, which has not been written. The model was checked for this by
flipping every bit below ``B(L) - 32`` of every chunk of one frame, one flip at
a time, in six configurations (8 to 18 bpp, ``W`` = 288 to 360, text, ui,
gradient and noise images). None of these decodes requested a word past the
chunk.

The decoder front's unit bench does not reach the check either, although it now
drives ``CRC_EN = 1`` (it writes the chunk CRC and counts the demultiplexer's
CRC mismatches, and a wrong seed is flagged on every chunk). The words of a line
exceed its content by less than ``f``, so a request past ``B(L) - 32`` needs a
line-end fullness above ``I - f'``. The rate control's checker asserts that bound
(``a_full_line_end``), and a refused configuration such as a small initial
offset or 7 bpp at ``W`` = 288 stops the simulation there. Verilator ignores the
scope of ``$assertoff``, so the bound cannot be lifted for one case without
lifting every assertion, and we did not do that. With the assertions off in a
trial build that was not kept, 7 bpp still gave no request past ``B(L) - 32``.
Giving the rate model ``f`` instead of ``f'`` with the CRC on keeps the checker
quiet, but no line of 200 random configurations went past ``B(L) - 32`` because
the margin in practice is wider than the field. The mutant, applied by hand to a
copy of the RTL, passes all 41 cases of the unit bench.

Make's ``-j`` sets how many rows run at once, one for every job, and two run
at once without ``-j`` (``MUTANT_JOBS`` in the top ``Makefile``).
``MUTANT_FLAGS=--record`` writes the outcomes into the table, and each row's
last outcome is in its ``result`` column.
