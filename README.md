# Hisar-DSC

Hisar-DSC is a line-based display stream codec for an XR headset's display
link: an encoder `hsr_enc` and a decoder `hsr_dec` in SystemVerilog, with a
bitstream of our own. It codes 8-, 10- and 12-bit RGB and YCbCr 4:4:4 at 8 to
18 bits per pixel in 1/16 steps, with up to eight slice engines that each code
one pixel per clock. It uses the YCoCg-R transform, median-adaptive
prediction, block prediction over offsets of 1 to 9, a 32-entry indexed colour
history, a fullness-driven QP with flatness and activity terms, three
substreams interleaved in 48-bit mux words, and a 1/16 bpp drain accumulator.
Every chunk can carry a CRC-32C in the last 32 bits of its budget
(`FORMAT.CRC_EN`, on after reset), so that a corrupted, lost, repeated or
misrouted chunk is flagged as an error of its own slice. Software can set the
decoder's start threshold from the link rate (`START_LEVEL.START_BITS`), and the
raster output holds its stream and flags `UNDERRUN` rather than send a pixel
that was not decoded in time. Every output port of both blocks comes from a
register, and no input port reaches an output port within a cycle. It is not
VESA DSC and is not compatible with it.

```
            +------------------------------- hsr_enc ------------------------------+
 pixels --> | splitter --> engine 0..S-1 --> rate buffers --> chunk packer         | --> chunks
 (AXI4-S)   |  engine: colour fwd, lookahead, decision, loop, substream coders,   |   (256-bit AXI4-S)
            |          balance FIFOs, mux-word model; rate control; line buffer   |
            |  APB4 registers, banked configuration, irq                          |
            +----------------------------------------------------------------------+
                                              |  link (testbench model)
            +------------------------------- hsr_dec ------------------------------+
 chunks --> | chunk demux --> receive buffers --> engine 0..S-1 --> raster output  | --> pixels
            |  engine: funnel shifters, substream decoders, rate control,         |
            |          loop, colour history, line buffer, colour inverse          |
            |  APB4 registers, banked configuration, irq                          |
            +----------------------------------------------------------------------+
```

## Builds

| parameter | large | small |
|---|---|---|
| `NUM_SLICES` | 8 | 2 |
| `PIXELS_PER_BEAT` | 8 | 2 |
| `MAX_SLICE_WIDTH` | 960 | 1280 |
| largest line | 7680 | 2560 |

The parameter defaults give the large build. The small build overrides the
three parameters at the top.

## Documents

| document | contents |
|---|---|
| `doc/architecture.rst` | units, pipelines, memories, flow control, budgets |
| `doc/bitstream.rst` | every bit on the link |
| `doc/rate_control.rst` | rate model, QP, coarse rule, default tables |
| `doc/interface.rst` | ports, registers, stream errors, resets |
| `doc/verification.rst` | test plan and cover points |
| `doc/design_review.rst` | review findings and what covers them |
| `sw/hsr_regs.h` | register header for software |
| `tools/README.rst` | the tools, their versions, which runs each step, layout and gate-level results |

## Running

The test command, which CI runs on a clean clone, is `bash .ci/run`. It
installs what it needs and then runs `make lint`, `make elab`, `make test`,
`make formal`, `make coverage` and `make mutants` in four lanes side by side
(lint, elaboration and the proofs in one, the other three in one each). Each
target keeps its own log under `build/ci`, its result and its time.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops and both builds, Verible format check |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make test` | unit benches and top-level tests on fixed seeds, both builds |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage of the suite, both builds |
| `make mutants` | every row of `dv/mutants/mutants.tsv` against its test |
| `make -C dv test-long` | full-height frames and long runs, not run by CI |
| `make -C dv reset-seeds` | reset tests (`RESET_TESTS`) over random initial states (`RESET_SEEDS`) on each build |
| `make -C dv flip-seeds` | the bit-flip tests over 20 seeds |
| `make -C dv soak` | the random, bit-flip and stall tests over `SOAK_SEEDS` |
| `make -C dv quality` | PSNR report on the project's and ffmpeg's images |
| `make synth` | synthesis of both tops of the large build at 480 MHz |
| `make pnr`, `make eq`, `make gate` | layout of the engine units, equivalence of the routed units, gate-level checks (`tools/README.rst`) |

The tools, their versions and the step each one runs are in `tools/README.rst`.

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures.

| figure | large | small | target | measured by |
|---|---|---|---|---|
| input ready during active lines, product geometry, 8 to 18 bpp, noise, text and gradient | 1.0 | 1.0 | 1.0 | `make test` (`throughput_*`, `product_line`) |
| decoder output pixels per clock, no gap inside a line | 8 | 2 | 8 / 2 | `make test` (`throughput_*`) |
| decoder line period with zero horizontal blanking | equal to the source | equal to the source | equal | `make test` (`throughput_*_zero_blanking`, `zero_blanking`) |
| latency, encoder input to decoder output, product timing (largest) | 1.862 lines | 1.678 lines | under 2 | `make test` (`throughput_*_product`, `product_line`) |
| latency with zero horizontal blanking (largest) | 2.181 lines of 960 cycles, 2.583 of 288 | 2.524 lines of 288 cycles | under 2, missed | `make test` (`throughput_*_zero_blanking`, `zero_blanking_latency`) |
| link buffer peak at the exact rate | 7,744 to 70,862 of 524,288 bits | 10,264 to 32,027 of 131,072 bits | no overflow or underflow | `make test` (`throughput_*`) |
| 129/16 bpp over a 3,840-line slice row: link drift | | 0 bits | 0 | `make test` (`rate_129_3840`, small build only, 330 s in CI) |

The flush, from the acceptance of a slice line's last input beat to the
first beat of its chunk on `m_axis` with the output not held back, in cycles,
largest (mean) over 32 chunks at the largest slice width, measured by the
`flush_*` tests of `make test` on the final RTL:

| content, rate | large | small |
|---|---|---|
| text, 8 bpp | 166 (159.2) | 161 (155.5) |
| text, 18 bpp | 178 (173.5) | 174 (162.8) |
| gradient, 8 bpp | 165 (159.1) | 156 (154.2) |
| gradient, 18 bpp | 170 (164.4) | 163 (160.2) |
| noise, 8 bpp | 174 (160.0) | 156 (153.6) |
| noise, 18 bpp | 176 (164.4) | 164 (159.6) |

The input-ready figure excludes the hold while each frame's configuration bank
is loaded, which falls on the frame's second beat, because the first waits in
the input skid buffer. The figures were read from the `measure` lines of
`make test` in the run of `bash .ci/run` on a clean clone of the final RTL
described under CI below, where the top-level suite passed 381 tests on the
two builds with 26 listed known failures and every unit bench passed. Every
throughput test checks the two-line latency bound. On the large build the
twelve zero-blanking throughput tests and `zero_blanking_latency` miss it and
are listed as known failures, as is `zero_blanking_latency` on the small
build. The other twelve are the `flush_*` tests (Known issues).

Seeds beyond the suite's own: on this landing's final RTL and bench,
`make -C dv soak` (its 31 default tests on both builds) passed 992 of 992 runs
with `SOAK_SEEDS` 5201 to 5216. Each seed draws the random tests'
configurations, tables included, and moves the images, stalls, flipped bits
and start states. A first run of seeds 5201 to 5204, before the bench's last
change, failed one run, `random_refused` on the large build with seed 5203,
and it failed the same way on release 1.1's RTL. It was a fault of the
bench's link model: after a refused frame, the next frame's link started while
the refused frame's stand-in chunks still stood ahead of it on the decoder's
input, which the decoder was taking at a beat a cycle. The bench now starts
that link once the stand-in chunks have moved (`doc/verification.rst`,
Refused frames).
`make -C dv reset-seeds` (`basic_rgb8` and `reset_first_cycle`, seeds 1 to
16, both builds) passed 64 of 64 on this landing's RTL. On release 1.1's
RTL, with a bench that predates the per-frame error-bit checks of the stream
tests, the drawn `CRC_EN` and the stronger backpressure, abort and clamp
checks, `SOAK_SEEDS` 5101 to 5110 passed 620 of 620 runs. During release 1.0, on its RTL before the demux's
input FIFO and the encoder's size tables and before the random tests drew
their configurations, `make -C dv soak` passed 840 of 840 runs on the small
build and 240 of 240 on the large, the long suite's random and mode tests 160
of 160 (small) and `random_long_*` 16 of 16 (large), and `reset-seeds` with
twelve reset and abort tests in `RESET_TESTS` 384 of 384 (small) and 192 of 192
(large). In `make -C dv test-long` on that RTL's small build 26 of 47
tests ran and passed, among them `full_frame` (2,560 lines, latency 1.841
lines, 1,151 s) and four 2,560-line throughput tests; the other 21 were not
run.

Chunk CRC (`CRC_EN = 1`, the reset value): the suite runs with the CRC on, and
17 release tests also run with it off (`*_crc_off`), which gives release 1.0's
chunks bit for bit. On this landing's RTL, `make -C dv flip-seeds` (its 19
bit-flip tests, syntax fields and CRC alike, seeds 1001 to 1020, both builds)
passed 760 of 760, with the error bits read at every frame boundary. On
release 1.1's RTL the six CRC flip tests over the same seeds passed 240 of
240: every one of the 404 (small) and 411 (large) random single-bit flips
anywhere in a chunk and of the 40 flips in the field on each build was
flagged in its own frame, 107 of the random flips on each build still parsed,
and only the flipped slice's row was damaged.
The minimum slice width with the CRC is 288 for every format except RGB 12 at
8 bpp, which needs 296 on the large build and 294 on the small
(`rate_control.rst`). At those widths group 0 of every line is free, and
4.7% of the groups are coarse for RGB 8 at 288 pixels but 57.6% (text) and
99% (gradient) for RGB 12 at its minimum (`crc_min_width_*`, `make test`).

Quality, RGB-domain PSNR from ffmpeg's psnr filter on the nine images of the
quality suite (the project's text, UI, PQ text, gradient, noise and colour
thrash images, and ffmpeg's testsrc2, smptehdbars and mandelbrot), measured by
`make -C dv quality` with the default tables and `CRC_EN = 1`, on the final
RTL of this landing, where all 48 runs of each build passed bit-exact against
the model:

| build | source | rate | median dB | min dB | target |
|---|---|---|---|---|---|
| large | 8-bit | 8 bpp | 49.64 | 14.47 | missed (minimum) |
| large | 10-bit | 10 bpp | 55.99 | 16.21 | missed (minimum) |
| small | 8-bit | 8 bpp | 49.36 | 14.36 | missed (minimum) |
| small | 10-bit | 10 bpp | 52.89 | 17.07 | missed (minimum) |

Images below 30 dB at the target points: white noise (14.4 to 21.5 dB) and the
33-colour thrash image (16.3 to 21.9 dB), whose content carries more
information than 3:1 allows. Mandelbrot at 8 bpp codes at 32.94 dB on the
small build's RTL and 30.15 dB on the large build's. The report also prints
PSNR against slice width at 8 bpp. The figures equal those of release 1.1,
as the bitstream did not change. With the models already built, the run of
both builds took about 10 minutes at three jobs, beside other work.

Timing sign-off at 480 MHz rests on two figures: the estimate of `make synth`
on the full blocks of the large build, which counts buffering, wires and the
clock tree, and the post-route slacks of `make pnr` at both corners
(`tools/README.rst`). Synthesis runs at the ASAP7 slow corner (RVT,
2,083 ps) with the macros as black boxes of their Liberty timing, by
`make synth.hsr_enc.large` and `make synth.hsr_dec.large` on the final RTL.

| block | cells | registers | area µm² | macros | estimate |
|---|---|---|---|---|---|
| `hsr_enc` | 1,141,525 | 195,712 | 223,271 | 104 | +44 ps |
| `hsr_dec` | 487,959 | 87,796 | 123,889 | 112 | +89 ps |
| one encoder engine | 139,469 | | 27,418 | 13 | |
| of it, the colour-history match | 45,319 | | 5,961 | 0 | |
| one decoder engine | 57,285 | | 14,926 | 14 | |

Before the colour-history match became one unit over the group's three
cycles, the encoder held 1,300,578 cells (242,451 µm², estimate +66 ps), one
engine 159,464 and its match 65,299 cells (8,350 µm²), against the review's
limit of 49,248 cells for the match.

The named paths below are report slacks before repair: ideal clocks, wires by
fan-out and no buffering. Nets of high fan-out make them worse than the
estimate, and they move by tens of picoseconds from run to run (the encoder
loop read +49, -91 and -61 ps in three runs of release 1.1 without a change
of its RTL, and the match -65 and -153 ps in two runs of one version of its
logic). They are information for the designers, not sign-off figures, and a
negative one is not a timing miss while the estimate and the layouts meet.

| named path | final RTL | release 1.1 |
|---|---|---|
| encoder colour-history pick | +332 ps | +161 ps |
| encoder colour-history match, whole | -47 ps | -115 ps |
| encoder loop | -19 ps | -61 ps |
| encoder decision stage | +13 ps | +28 ps |
| encoder register to register, worst (`hsr_enc_sizes`) | -96 ps | |
| encoder lookahead | +141 ps | +140 ps |
| encoder mux-word model / balance FIFO pops | +204 / +132 ps | +93 / +51 ps |
| encoder rate model: whole, report to fullness, fullness to QP, bound, limit | -44, +86, +172, +117, +363 ps | not named, +244, +184, +118, +334 ps |
| decoder rate model: report to fullness, fullness to QP, bound, limit | -86, +161, +155, +523 ps | the same |
| decoder front, worst reg2reg | -240 ps | the same |
| decoder funnels | -87 ps | the same |
| decoder prefix decode / stuffing | +60 / +108 ps | the same |
| decoder loop | -3 ps | the same |
| decoder colour history | +293 ps | the same |
| chunk packer in / out, demux in / out | +327 / +327, +279 / +283 ps | +287 / +292, +279 / +283 ps |
| macro inputs: balance FIFO, rate buffer, receive buffer | +404, +1,155, +407 ps | +362, +997, +407 ps |
| input port to register (encoder / decoder) | -134 / +8 ps | -64 / +8 ps |

`make in2out.hsr_enc.large` and `make in2out.hsr_dec.large` list no path from
an input port to an output port. The decoder's worst report path runs from
the rate model's queue head (`meta_head`, 58 loads after its inverter)
through the stuffing adders into the front's registered word count. The same
front laid out alone by `make pnr.hsr_dec_front` meets 480 MHz at both
corners.

Layout, equivalence and gate level: `tools/README.rst` holds the tables of
`make pnr` (unit by unit, large-build sizes), `make eq` and `make gate`. Each
of the thirteen units, the clock-crossing FIFO among them, routed with every
net routed, no router DRC violation and no negative setup or hold slack at
either corner, and `make eq` proved each routed netlist equal to its RTL, on
the RTL of its last layout. The encoder core, whose logic this landing
changed, was laid out and proved again on the final RTL (setup slack +241 ps
at the slow corner, hold +19.3 ps at the fast one). `make gate` passed both
its checks (reset from unknown state, and `basic_rgb8` on the netlists) on
the final netlists of both builds (`GATE_CONFIG=large` for the large one).

Formal proofs, `make formal` (wall times from this landing's run of
`bash .ci/run` described under CI below, beside the other lanes; a run fails
past 2,700 s):

| run | unit and property | engine | depth | result |
|---|---|---|---|---|
| `rate_ctrl.coarse` | `hsr_rate_ctrl`: exact slice budget, `0 <= F <= M`, every decision by the coarse rule | k-induction | unbounded | pass (43 s) |
| `rate_ctrl.free` | the same with free groups possible | k-induction | unbounded | pass (44 s) |
| `enc_balance.occupancy` | `hsr_enc_balance`: no overflow or underflow at its 192 words, any RAM data | k-induction | unbounded | pass (72 s) |
| `enc_balance.order` | `hsr_enc_balance`: bits in order, zero padding | smtbmc (bitwuzla) | 12 | pass (83 s) |
| `ich.history` | `hsr_ich`: valid entries distinct, move to front, with the induction invariants | smtbmc | 12 | pass (45 s) |
| `ich.history_small` | the same at 8 entries of 6-bit pixels | k-induction (bitwuzla), depth 3 | unbounded | pass (4 s) |
| `ich.order` | `hsr_ich`: pending pixels applied in order | k-induction | unbounded | pass (8 s) |
| `ich.lag` | `hsr_ich`: lookups see the history of group `n - 3` | smtbmc | 12 | pass (14 s) |
| `enc_ich.history` | `hsr_enc_ich`, the encoder's history: valid entries distinct and filled from entry 0, move to front, clear, with the induction invariants | k-induction (bitwuzla), depth 3 | unbounded | pass (936 s) |
| `enc_ich.history_small` | the same at 8 entries of 6-bit pixels | k-induction (bitwuzla) | unbounded | pass (3 s) |
| `enc_ich.order` | `hsr_enc_ich`: pushed pixels applied in push order | k-induction | unbounded | pass (5 s) |
| `enc_ich.lag` | `hsr_enc_ich`: copy `c` of a slice row holds exactly groups 0 to `c - 3`, equal to a reference with its own queue | smtbmc (bitwuzla) | 12 | pass (32 s) |
| `fifo.depth3`, `fifo.depth4` | `hsr_fifo`: count, flags, order | k-induction | unbounded | pass (1 s, 2 s) |
| `enc_ratebuf` | `hsr_enc_ratebuf`: lines held within the macro's words, no read of an unwritten line, one chunk end pending | k-induction | unbounded | pass (23 s) |
| `dec_rxbuf.head` | `hsr_dec_rxbuf`: the head descriptor's copy equals its entry in every field, with the padding and damaged-flag forwarding | k-induction | unbounded | pass (5 s) |
| `dec_rxbuf.bound` | `hsr_dec_rxbuf`: beats held within the macros' 256 words, every head read and read-ahead of a written beat | k-induction (bitwuzla) | unbounded | pass (25 s) |
| `dec_rxbuf.full` | `hsr_dec_rxbuf`: a full buffer is reached under the same assumptions (witness) | abc bmc3 | 264 | pass (29 s) |
| `crc_step` | `hsr_crc_step`: the 256-bit step equals 256 serial one-bit steps, on every unit input and zero (both sides are linear) | smtbmc | combinational | pass (14 s) |
| `cdc_fifo.prove` | `hsr_cdc_fifo` with two free clocks and resets: every entry read once, in order, never before it is written, no overflow or underflow, nothing offered while a half or its peer is in reset | abc pdr | unbounded | pass (554 s) |
| `cdc_fifo.cover` | the FIFO fills and its read pointer wraps (witness) | smtbmc | 60 | pass (5 s) |
| `cdc_handshake.prove` | `hsr_cdc_handshake`: one value open at a time, each delivered once and unchanged, the source register still until captured | abc pdr | unbounded | pass (4 s) |
| `cdc_handshake.cover` | a second value completes after the first (witness) | smtbmc | 60 | pass (5 s) |

The two rate-model proofs run on the registered drain stage. Their induction
rests on invariants that tie
each registered term to its direct form, each stage to the group it holds,
and each decision to the coarse rule of `doc/rate_control.rst` evaluated on
the unit's own fullness.

The receive buffer's proofs assume that every chunk is one slice line of
`B(L)` bits in `ceil(B(L) / 256)` beats with `1 <= B(L) <= 23040`, the rate
model's line budget; this ties the buffer's bound to the rate model. Each
bank's `CRC_EN` is free and may change at any cycle, and a chunk of a bank
with `CRC_EN` set has `B(L) > 32`, so that its end `B(L) - 32` is positive. The
`dec_rxbuf.full` run is a witness that the bound is reached under those
assumptions, and passes only when it finds the full buffer. The rate
buffer's proof assumes that a chunk stays open at least four cycles, which
every slice line of the minimum width exceeds. `ich.history_small` reads a
package with 8 entries of 6-bit pixels in place of the 32 entries of 38 bits.

Coverage, `make coverage` (Verilator line and branch coverage per block,
every cover property of `rtl/hsr_enc_cov.sv` and `rtl/hsr_dec_cov.sv` hit,
90% per block required). Each build runs a list of 24 tests
(`COVERAGE_SMALL_TESTS` and `COVERAGE_LARGE_TESTS` in `dv/Makefile`), which
`dv/coverage_select.py` chose from the per-test data of a full run (the small
suite except `rate_129_3840`, and 51 tests of the large build) so that they
cover exactly the points of that run at the least test time. The report fails
when a block misses more lines or branches than that run did, and
`doc/verification.rst` gives the commands that run the whole suite with
counters and choose the lists again. Exclusions, each with its reason, are in
`dv/coverage_exclusions.tsv`: the cover modules, the macro simulation models
and the checkers listed there. The procedural lines of the other checkers
count with their block.

| build | block | lines | branches |
|---|---|---|---|
| small (24 tests) | `hsr_enc` | 96.5% (653 of 677) | 96.9% (835 of 862) |
| small (24 tests) | `hsr_dec` | 95.8% (572 of 597) | 97.1% (709 of 730) |
| large (24 tests) | `hsr_enc` | 96.3% (649 of 674) | 96.7% (832 of 860) |
| large (24 tests) | `hsr_dec` | 95.6% (565 of 591) | 96.4% (700 of 726) |

These figures and every cover property's hit (234 on the two builds) come
from the coverage lane of this landing's CI run described below. The
encoder's counts changed with its colour-history match, and no block misses
more points than the full run that the lists were chosen from.

Mutants (deliberate test bugs applied to copies of `rtl/`), table
`dv/mutants/mutants.tsv`, `make mutants`: 65 rows, M01 to M75 less ten
retired, M39 to M50 on the chunk CRC's lines, M52 to M64 on the clock-crossing
wrappers and M65 to M75 on the encoder's colour history and its match. In
this landing's CI run, 55 rows were killed by the test their row names, and
M06, M11, M27, M30, M44, M47, M48 and M50 were proved equivalent again
(`dv/mutants/equiv.py`). M20 and M49 are waived with their reasons. Each row is
found by its text and its occurrence in the file, and `make mutants` first
checks that every row still resolves to its line (`dv/mutants/anchors.py`).
The eight top-level test commands share three baselines, one bench per pairing
of blocks in RTL, and a top-level row starts from a copy of its pairing's
bench, so that only the block holding the mutated line is verilated again
(`doc/verification.rst`, mutants).

CI (`bash .ci/run` on a clean clone, eight cores, nothing else on the
machine). On the RTL of this landing it took 1,200 s from start to end,
against the half hour that CI aims at: lint 180 s, elab 8 s, formal 1,006 s,
test 776 s, coverage 651 s and mutants 794 s, each measured beside the others.
The lane of lint, elaboration and the proofs now sets the time, and in it
`enc_ich.history` (936 s) and `cdc_fifo.prove` (554 s).

The run of release 1.1 on its RTL took 2,523 s (test lane 2,506 s). Three
attempts brought it down:

- The first made `make test` verilate the encoder once per build, had each
  mutant read its copy of `rtl/` by relative paths so that its build takes the
  C++ its line does not reach from the compiler cache, and ran as many
  coverage tests at a time as there are cores. The 2,523 s run is its result.
- The second put seven proofs on faster solvers (`make formal` 519 to 195 CPU
  s, same properties, depths and sizes), chose coverage lists of 24 tests per
  build that cover the points of the full run (6,219 to 1,989 test seconds),
  and shared three mutant baselines (4,610 to 3,212 CPU s on an intermediate
  version). Its one CI run shared the machine with other work and measured
  nothing.
- The third, in this landing, verilates the slice engines of the large
  build's test models as hierarchical blocks (`doc/verification.rst`,
  Models). Each model built alone, the large encoder's compile went from 858
  to 149 CPU s and the large decoder's from 222 to 140, and the large build's
  tests ran about 10% faster. The small build and the coverage and mutant
  models stay flat. The long tests start first in their listed order and have
  a time-out of 1,800 s of their own, because `rate_129_3840` had reached
  719 s of the former 900 s on a loaded machine. It took 330 s in the run
  above.

## Known issues

`VERSION` reads `0x00010001` (release 1.1, with the chunk CRC). Each line below is a
missed target, a weakness or a check not made, with its figure and reason.
None is a known data corruption or hang.

- Latency is under two line times only with blanking. With zero horizontal
  blanking, where the line time is the active cycles alone, the large build
  measures 2.130 to 2.181 line times of 960 cycles in its twelve
  `throughput_*_zero_blanking` tests, and `zero_blanking_latency` (288-pixel
  slices) 2.583 on the large build and 2.524 on the small; these 14 tests are
  listed known failures. A chunk leaves only when its slice line is complete
  and the link sends the line's chunks one after another, so a line's last
  slice starts decoding 1.875 line times (large) or 1.5 (small) after its
  first pixel arrived, the floor of `doc/architecture.rst` (Budgets). The
  encoder then adds 156 to 178 cycles at product widths from a slice's last
  input beat to its chunk's first beat (`flush_*`, below), most of it the
  mux-word model's run through the line's last 120 groups at one group a
  cycle, which alone exceeds the eighth of a line left on the large build. On
  the large build at 288-pixel slices the floor itself, 1.875 x 288 = 540
  cycles plus that flush, is above two line times of 288 cycles. Three
  attempts have been made. In release 1.1, `START_BITS` set from the link
  rate and the raster start without its former margins took 0.02 to 0.07
  line times off. In this landing the mux-word model stepped each group as
  soon as its words were whole in the balance FIFOs: bit-exact, and the large
  build's zero-blanking figures fell to 2.024 to 2.110 (`make test` on that
  RTL), but its flush then followed the content from line to line, and a
  later chunk with a longer flush than the frame's first missed its slot on
  the link, so four passing small-build tests underflowed. The model keeps
  its fixed lag of `SSM_DELAY` groups. A shorter longest flush (a line-end
  run of more than one group a cycle) is the way left, and by the figures
  above it would not bring the large build under two line times alone.
- The six `flush_*` tests on each build (text, gradient and noise at 8 and
  18 bpp, `make test`) are listed known failures. They measure the cycles
  from a slice line's last input beat to its chunk's first beat, with the
  output not held back: 165 to 178 on the large build and 156 to 174 on the
  small (the table under Measured results), against 148 and 142, which the testbench sums from the 120-group
  run at one group a cycle and the stages that `doc/architecture.rst` lists.
  The architecture notes do not state the encoder's whole pipeline from the
  last pixel to the chunk's first beat, so the bound is the testbench's own
  sum and is short of the design by 14 to 32 cycles. Every chunk and pixel of
  these tests matches the model.
- Timing at 480 MHz is signed off by the estimate of `make synth` on the full
  large blocks (+44 ps on the encoder, +89 ps on the decoder) and by the
  post-route slacks of `make pnr` (every unit at both corners,
  `tools/README.rst`). Both meet, so no timing miss is listed. Several report
  slacks before repair are negative (the table above), and they are
  information. The colour-history match is now one unit of 45,319 cells per
  engine against the review's limit of 49,248.
- Port timing: every output port of both blocks now comes from a register
  (`interface.rst`, Port timing), and `make in2out` lists no path from an
  input port to an output port on either top of either build. The
  frame-start beat now moves at the port before its bank is prepared and
  waits in the input skid buffer, so the latency measured from it to the
  decoder output grows by that preparation (about 18 cycles) on a frame's
  first line, and the decoder output stage adds one cycle to every line.
  `zero_blanking_latency` on the small build went from 2.451 to 2.521 line
  times; it was a known failure before. The throughput tests' latency
  margins are unchanged in effect (`product_line` 1.677 line times on the
  small build). The M03 mutant's line (the completer's reset guard) is gone,
  and its replacement M51 is killed by `reset_first_cycle`.
- Mutants: two rows are waived (M20 and M49), the most the project allows.
  M49 moves the receive buffer's end of coded data with the CRC on, and acts
  only through the front's check for a word past that end, which the rate
  model keeps out of reach on every accepted configuration. A proof over the
  front and the rate model would call it equivalent and has not been written.
  M06 is proved equivalent only under the assumption that the configuration
  is one the configuration check accepts (`doc/verification.rst`).
- The chunk CRC's proof (`formal.crc_step`) shows the 256-bit step equal to
  256 serial one-bit steps on every unit input (one bit set) and from the zero
  state, and relies on both being linear over GF(2) for the rest. The proof
  over all 2^288 inputs at once did not close in 5 to 10 minutes with three
  engines. The same property runs as a concurrent assertion in simulation.
- At the CRC's minimum width for RGB 12 at 8 bpp (296 and 294 pixels) most
  groups are coarse (57.6% on text, 99% on gradient), so the picture is poor
  although every line starts free.
- Layout (`make pnr`) and equivalence (`make eq`) run unit by unit, and the
  whole blocks are not laid out. The rows of `tools/README.rst` come from
  several runs, each on the RTL of its unit's last change. Four or more units
  end with less hold slack at the fast corner than the flow's 20 ps margin,
  all of it positive (lowest 15.9 ps, `hsr_enc_ratebuf`).
- Formal: four proofs are bounded. The decoder's colour history has its
  distinct entries proved unbounded only at 8 entries of 6-bit pixels; at full
  size the induction step did not finish in 6 minutes, so `ich.history` is
  bounded at 12 cycles. The encoder's own history closes by induction at full
  size (`enc_ich.history`). `ich.lag`, `enc_ich.lag` and `enc_balance.order`
  are bounded at 12. The clock-crossing proofs are safety properties, and the
  delivery of every value written is checked by the unit bench only. The
  rate model is proved only at widths below the minimum slice width, where a
  line has four groups and the ramp never resets.
- Decoder backpressure: the four `dec_backpressure_*` tests hold the
  decoder's output until the receive buffers fill. Three of them require at
  least 50 falls of `s_axis_tready` inside chunks per frame, counted only with
  a beat offered while a receive buffer could be full, and the lowest count on
  the suite's seeds is 62. Every backpressure test fails on a fall while no
  buffer could be full. The abort test cuts frame 0 after enough beats to fill
  every receive buffer and the input FIFO, and its frame-1 start then meets a
  full input FIFO (`c_dec_abort_waits_input_full`). It does so on one image and
  seed per build.
- Coverage: some lines and branches are reached by no test (figures above).
  The clamp functions of the decoder's loop, back half and colour inverse show
  zero on their low and high branches however often they run, because
  Verilator never counts a function branch that ends in `return`. The
  `clamp_*` tests make the decoder clamp at the top and check it. A syntax
  error in a line's last group, after which the front turns the slice's
  already opened next line to fill, is tested by `err_last_group_*`. The
  front's check for a word past the chunk's end is never reached (M49).
  Each cover module sees only its own block's reset, so the
  "reset alone" points rely on the tests' construction. BP offsets 3, 6 and 9
  at the left edge are never chosen by the encoder (each ties with a smaller
  offset); the decoder is driven with them by `bp_left_edge_offsets`.
- Stream errors: after a chunk whose `tlast` or `tkeep` disagrees with
  `B(L)`, the receive buffer's damaged flag is stored one cycle after the
  beat enters the buffer, before the chunk can count as complete, and nothing
  checks that margin directly.
- `FRAME_COUNT` wrapping is not tested: it needs 2^32 frames of at least 288
  cycles. A W1C write meeting a new event on `SLICE_ERR` or `CRC_ERR` itself
  cannot be seen at the ports; the meeting is tested on `STATUS`.
- Quality: white noise and the 33-colour thrash image code below 30 dB at the
  target points, and the tables were tuned on the suite's own images. At
  8 bpp, slices from 288 to 480 pixels still code poorly, because each line
  must end several hundred bits below its start.
- A short input line holds `s_axis_tready` low while the encoder completes it,
  up to 959 cycles on the large build.
- The random tests of `make test` have at most 4 lines and those of the long
  suite at most 64. Their drawn tables keep each `RC_OFS` within 8 of its
  default and `RC_TH` ascending.
- `make -C dv test-long` has not run to its end on the large build. On this
  landing's RTL, `make -C dv test-long CONFIGS=small` passed 47 of 47 on the
  small build (eight jobs on an idle machine, longest test 473 s,
  `full_frame` 2,560 lines with latency 1.841 line times, the `*_full`
  throughput tests at most 1.841 at product timing and 1.756 to 1.795 at zero
  blanking). The large build's part ran for 18 minutes at four jobs before it
  was stopped to leave the machine to the CI run: 22 of its 48 tests passed
  (`backpressure_long`, the three `modes_*`, the sixteen `random_long_*`,
  `rate_129_3840` and `zero_blanking_product`), four 3,840-line tests
  (`full_frame` and three `throughput_128_*_product_full`) were stopped
  unfinished, and the other 22 did not start.
- The link clock domain of release 2.0 is not built. Its specification
  (`doc/interface.rst` and `doc/architecture.rst`, each section marked as
  release 2.0), its review findings L1 to L8 (`doc/design_review.rst`) and the
  three crossing wrappers (`hsr_cdc_sync`, `hsr_cdc_fifo`,
  `hsr_cdc_handshake`, with their checkers, the unit bench `dv/unit/cdc`, the
  proofs `cdc_fifo.*` and `cdc_handshake.*`, mutants M52 to M64 and the
  layout of `hsr_cdc_fifo`) are in this tree, but neither top instantiates a
  wrapper, and no top-level test of L1 to L8 exists yet. Lint and elaboration
  check the wrappers as tops of their own.
- The large build's test models verilate the slice engines as hierarchical
  blocks only with an empty file of hierarchical parameters, because the
  simulator's front end otherwise inlines a block with parameters again
  without a message (`doc/verification.rst`, Models). The coverage and
  mutant models stay flat.
- The rate model computes group 0's drain as a full group when a line has a
  single group. No legal configuration has fewer than 96 groups.
