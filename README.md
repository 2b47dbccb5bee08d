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
| latency, encoder input to decoder output, product timing (largest) | 1.862 lines | 1.677 lines | under 2 | `make test` (`throughput_*_product`, `product_line`) |
| latency with zero horizontal blanking (largest) | 2.180 lines of 960 cycles, 2.580 of 288 | 2.521 lines of 288 cycles | under 2, missed | `make test` (`throughput_*_zero_blanking`, `zero_blanking_latency`) |
| link buffer peak at the exact rate | 7,744 to 70,862 of 524,288 bits | 10,264 to 32,027 of 131,072 bits | no overflow or underflow | `make test` (`throughput_*`) |
| 129/16 bpp over a 3,840-line slice row: link drift | | 0 bits | 0 | `make test` (`rate_129_3840`, small build only, 397 s in CI) |

The input-ready figure excludes the hold while each frame's configuration bank
is loaded, which falls on the frame's second beat, because the first waits in
the input skid buffer. The figures were read from the `measure` lines of
`make test` in the run of `bash .ci/run` on a clean clone of the final RTL
described under CI below, where the top-level suite passed 381 tests on the
two builds with 14 listed known failures and every unit bench passed. Every
throughput test checks the two-line latency bound. On the large build the
twelve zero-blanking throughput tests and `zero_blanking_latency` miss it and
are listed as known failures, as is `zero_blanking_latency` on the small
build.

Seeds beyond the suite's own, on the final RTL: `make -C dv soak` with
`SOAK_SEEDS` 5101 to 5110 passed 620 of 620 runs (its 31 default tests on both
builds). Each seed draws the random tests' configurations, tables included,
and moves the images, stalls, flipped bits and start states. The bench of that
run predates the per-frame error-bit checks of the stream tests, the drawn
`CRC_EN` and the stronger backpressure, abort and clamp checks. `make -C dv
reset-seeds` (`basic_rgb8` and `reset_first_cycle`, seeds 1 to 16) passed 64
of 64 on the final RTL. During release 1.0, on its RTL before the demux's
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
chunks bit for bit. `make -C dv flip-seeds` on the six CRC flip tests of both
builds, seeds 1001 to 1020, passed 240 of 240 on the final RTL, with the error
bits read at every frame boundary. Every one of the 404 (small) and 411
(large) random single-bit flips anywhere in a chunk and of the 40 flips in the
field on each build was flagged in its own frame, 107 of the random flips on
each build still parsed, and only the flipped slice's row was damaged.
The minimum slice width with the CRC is 288 for every format except RGB 12 at
8 bpp, which needs 296 on the large build and 294 on the small
(`rate_control.rst`). At those widths group 0 of every line is free, and
4.7% of the groups are coarse for RGB 8 at 288 pixels but 57.6% (text) and
99% (gradient) for RGB 12 at its minimum (`crc_min_width_*`, `make test`).

Quality, RGB-domain PSNR from ffmpeg's psnr filter on the nine images of the
quality suite (the project's text, UI, PQ text, gradient, noise and colour
thrash images, and ffmpeg's testsrc2, smptehdbars and mandelbrot), measured by
`make -C dv quality` with the default tables and `CRC_EN = 1`, on this
landing's RTL before its timing changes (the registered ports, the rate
model's drain stage and the decoder front's second attempt), and not run
again on the final RTL:

| build | source | rate | median dB | min dB | target | measured on |
|---|---|---|---|---|---|---|
| large | 8-bit | 8 bpp | 49.64 | 14.47 | missed (minimum) | the RTL, 48 of 48 bit-exact |
| large | 10-bit | 10 bpp | 55.99 | 16.21 | missed (minimum) | the RTL |
| small | 8-bit | 8 bpp | 49.36 | 14.36 | missed (minimum) | the RTL, 48 of 48 bit-exact |
| small | 10-bit | 10 bpp | 52.89 | 17.07 | missed (minimum) | the RTL |

Images below 30 dB at the target points: white noise (14.4 to 21.5 dB) and the
33-colour thrash image (16.3 to 21.9 dB), whose content carries more
information than 3:1 allows. Mandelbrot at 8 bpp codes at 32.94 dB on the
small build's RTL and 30.15 dB on the large build's. The report also prints
PSNR against slice width at 8 bpp. The large build's run took about 5,200 s,
3,200 s of it the encoder model's compile, on a machine loaded by other jobs.

Synthesis of the large build at the ASAP7 slow corner (RVT, 2,083 ps), macros
as black boxes of their Liberty timing, from `make synth.hsr_enc.large`
(473 s with three threads) and `make synth.hsr_dec.large` (272 s with two) on
the final RTL, on a machine also running tests. The estimate is synthesis's
estimate of the layout. The named paths are report slacks with ideal clocks,
beside the same reports on release 1.0 where they were named then.

| block | cells | registers | area µm² | macros | estimate |
|---|---|---|---|---|---|
| `hsr_enc` | 1,300,578 | 193,000 | 242,451 | 104 | +66 ps |
| `hsr_dec` | 487,959 | 87,796 | 123,889 | 112 | +89 ps |
| one encoder engine | 159,464 | | 29,815 | 13 | |
| of it, the colour-history match | 65,299 | | 8,350 | 0 | |
| one decoder engine | 57,285 | | 14,926 | 14 | |

| named path | final RTL | release 1.0 |
|---|---|---|
| encoder colour-history pick | +161 ps | -252 ps |
| encoder colour-history match, whole | -115 ps (missed) | |
| encoder loop | -61 ps (missed) | +31 ps |
| encoder decision stage | +28 ps | +100 ps |
| encoder lookahead | +140 ps | -14 ps |
| encoder mux-word model / balance FIFO pops | +93 / +51 ps | +39 / -108 ps |
| encoder rate model: report to fullness, fullness to QP, bound, limit | +244, +184, +118, +334 ps | +48, -5, -29 (threshold and bound) |
| decoder rate model: report to fullness, fullness to QP, bound, limit | -86 (missed), +161, +155, +523 ps | |
| decoder front, worst reg2reg | -240 ps (missed) | -232 ps (funnel and front) |
| decoder funnels | -87 ps (missed) | |
| decoder prefix decode / stuffing | +60 / +108 ps | |
| decoder loop | -3 ps (missed) | |
| decoder colour history | +293 ps | |
| chunk packer in / out, demux in / out | +287 / +292, +279 / +283 ps | |
| macro inputs: balance FIFO, rate buffer, receive buffer | +362, +997, +407 ps | |
| input port to register (encoder / decoder) | -64 / +8 ps | |

`make in2out.hsr_enc.large` and `make in2out.hsr_dec.large` list no path from
an input port to an output port. The encoder's input-to-register miss runs
from `s_axis_tuser` through the input skid buffer's pass-through into the
splitter's line count of a cut frame. The decoder's worst path runs from the
rate model's queue head (`meta_head`, 58 loads after its inverter) through the
stuffing adders into the front's registered word count, and the decoder's
report-to-fullness miss starts at the front's state. The same front on its
own, laid out by `make pnr.hsr_dec_front`, meets 480 MHz at both corners with
150 ps of setup slack at the slow one (`tools/README.rst`). The second
attempt at the front gave -127 ps for this path on the RTL before the
registered drain stage of the rate model, and these report slacks move by
tens of picoseconds from run to run (the encoder loop read +49, -91 and
-61 ps in three runs of this landing without a change of its RTL). Release
1.0 missed the estimate by 100 ps on the encoder and 31 ps on the decoder.

Layout, equivalence and gate level: `tools/README.rst` holds the tables of
`make pnr` (unit by unit, large-build sizes), `make eq` and `make gate`. Each
of the twelve units routed with every net routed, no router DRC violation and
no negative setup or hold slack at either corner, and `make eq` proved each
routed netlist equal to its RTL, on the RTL of its last layout. The units
whose logic this landing changed (the encoder core, the balance FIFO, the
chunk packer, the receive buffer, the chunk demux and the decoder front and
back) were laid out and proved again on the final or merged RTL. `make gate`
passed on the small build's encoder and decoder before the colour-history
rework and has not been run since.

Formal proofs, `make formal` (wall times from the second attempt's run of
`bash .ci/run` described under CI below, beside the other lanes on a loaded
machine; a run fails past 2,700 s):

| run | unit and property | engine | depth | result |
|---|---|---|---|---|
| `rate_ctrl.coarse` | `hsr_rate_ctrl`: exact slice budget, `0 <= F <= M`, every decision by the coarse rule | k-induction | unbounded | pass (199 s) |
| `rate_ctrl.free` | the same with free groups possible | k-induction | unbounded | pass (217 s) |
| `enc_balance.occupancy` | `hsr_enc_balance`: no overflow or underflow at its 192 words, any RAM data | k-induction | unbounded | pass (63 s) |
| `enc_balance.order` | `hsr_enc_balance`: bits in order, zero padding | smtbmc (bitwuzla) | 12 | pass (356 s) |
| `ich.history` | `hsr_ich`: valid entries distinct, move to front, with the induction invariants | smtbmc | 12 | pass (229 s) |
| `ich.history_small` | the same at 8 entries of 6-bit pixels | k-induction (bitwuzla), depth 3 | unbounded | pass (15 s) |
| `ich.order` | `hsr_ich`: pending pixels applied in order | k-induction | unbounded | pass (20 s) |
| `ich.lag` | `hsr_ich`: lookups see the history of group `n - 3` | smtbmc | 12 | pass (64 s) |
| `fifo.depth3`, `fifo.depth4` | `hsr_fifo`: count, flags, order | k-induction | unbounded | pass (6 s, 7 s) |
| `enc_ratebuf` | `hsr_enc_ratebuf`: lines held within the macro's words, no read of an unwritten line, one chunk end pending | k-induction | unbounded | pass (66 s) |
| `dec_rxbuf.head` | `hsr_dec_rxbuf`: the head descriptor's copy equals its entry in every field, with the padding and damaged-flag forwarding | k-induction | unbounded | pass (15 s) |
| `dec_rxbuf.bound` | `hsr_dec_rxbuf`: beats held within the macros' 256 words, every head read and read-ahead of a written beat | k-induction (bitwuzla) | unbounded | pass (68 s) |
| `dec_rxbuf.full` | `hsr_dec_rxbuf`: a full buffer is reached under the same assumptions (witness) | abc bmc3 | 264 | pass (69 s) |
| `crc_step` | `hsr_crc_step`: the 256-bit step equals 256 serial one-bit steps, on every unit input and zero (both sides are linear) | smtbmc | combinational | pass (46 s) |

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
| small (24 tests) | `hsr_enc` | 96.3% (655 of 680) | 96.7% (828 of 856) |
| small (24 tests) | `hsr_dec` | 95.8% (572 of 597) | 97.1% (709 of 730) |
| large (24 tests) | `hsr_enc` | 96.3% (652 of 677) | 96.7% (826 of 854) |
| large (24 tests) | `hsr_dec` | 95.6% (565 of 591) | 96.4% (700 of 726) |

These figures and every cover property's hit on both builds come from the
coverage lane of the last CI run described below. They equal those of the
full run that the lists were chosen from, point for point.

Mutants (deliberate test bugs applied to copies of `rtl/`), table
`dv/mutants/mutants.tsv`, `make mutants`: 42 rows, M01 to M51 less nine
retired, M39 to M50 on the chunk CRC's lines. In both CI runs described below, 32 rows
were killed by the test their row names, and M06, M11, M27, M30, M44, M47,
M48 and M50 were proved equivalent again (`dv/mutants/equiv.py`). M20 and M49
are waived with their reasons. Each row is found by its text and its
occurrence in the file, and `make mutants` first checks that every row still
resolves to its line (`dv/mutants/anchors.py`). The eight top-level test
commands share three baselines, one bench per pairing of blocks in RTL, and a
top-level row starts from a copy of its pairing's bench, so that only the block
holding the mutated line is verilated again (`doc/verification.rst`, mutants).

CI (`bash .ci/run` on a clean clone, eight cores). On the RTL of this landing,
the run of release 1.1 with nothing else on the machine took 2,523 s from
start to end: lint 296 s, elab 13 s, formal 811 s, test 2,506 s, coverage
1,906 s and mutants 1,538 s, each measured beside the others. The machine's
load average stayed between 8 and 35, so the lanes' total work, and not their
order, sets the time. Two attempts were made to bring it under the half hour
that CI aims at.

The first attempt made `make test` verilate the encoder once per build, with
the whole-encoder check of `enc_input` linking the top-level build's models,
had each mutant read its copy of `rtl/` by relative paths so that its build
takes the C++ its line does not reach from the compiler cache, and ran as many
coverage tests at a time as there are cores. The run above is its result.

The second attempt cut the work of three lanes. Each figure is the user and
system time of the target alone, measured on a machine shared with other work:

| change | measured by | before | after |
|---|---|---|---|
| seven proofs on a faster solver, same properties, depths and sizes | `make formal` | 519 CPU s | 195 CPU s |
| coverage lists of 24 tests per build in place of the whole small suite and 51 large tests | `make coverage`, test seconds of the lists in the run above | 6,219 s | 1,989 s |
| three shared mutant baselines, rows built from a copy of their baseline's bench, tests stopped at the first error | `make mutants MUTANT_JOBS=8`, an intermediate version of the change | 4,610 CPU s | 3,212 CPU s |

The run of `bash .ci/run` on the merged tree of the second attempt passed
every lane but the test lane, whose `rate_129_3840` ran past its 900 s
time-out. That run shared the machine with a full mutant run and a full
top-level suite of two other branches for most of its time, so its total of
3,566 s (lint 853 s, elab 41 s, formal 368 s, coverage 2,905 s, mutants
2,971 s) measures neither attempt. The tree of that run also held a third
change, the slice engines verilated once as hierarchical blocks of the
simulation models, which cut the compile of the large encoder's model from
2,441 to 622 CPU s. It is not in this landing: in the same run the suite's
tests took two to seven times their earlier wall time (`rate_129_narrow` 869 s
against 134 s), and it was taken out before that was explained. Run later side
by side with the flat models under the same load, the hierarchical models ran
the large build's long tests 10 to 18% faster and the small build's about 5%
slower (`small/rate_129_3840` 350 against 332 CPU s), so the slow run was the
load. The change waits for a CI run of its own. Without that change, the tree as it lands then ran
`make -C dv test` on both builds: 381 passed with the 14 listed known
failures, `rate_129_3840` in 719 s and `rate_129_narrow` in 204 s, with the
other branch's suite still loading the machine.

## Known issues

`VERSION` reads `0x00010001` (release 1.1, with the chunk CRC). Each line below is a
missed target, a weakness or a check not made, with its figure and reason.
None is a known data corruption or hang.

- Latency is under two line times only with blanking. With zero horizontal
  blanking, where the line time is the active cycles alone, the large build
  measures 2.129 to 2.180 line times of 960 cycles in its twelve
  `throughput_*_zero_blanking` tests, and `zero_blanking_latency` (288-pixel
  slices) 2.580 on the large build and 2.521 on the small; these 14 tests are
  listed known failures. Two attempts were made: `START_BITS` set from the
  link rate, and the raster start without its former margins. Together they
  took 0.02 to 0.07 line times off the release figures, and the registered
  ports then added about 18 cycles on a frame's first line and one on every
  line (Port timing below). A chunk leaves only
  when its slice line is complete and the link sends the line's chunks one
  after another, so a line's last slice starts decoding 1.875 line times
  (large) or 1.5 (small) after its first pixel arrived. The encoder then adds
  about 136 cycles from a slice's last pixel to its complete chunk, most of it
  the mux-word model's run through the line's last 120 groups at one group a
  cycle, which alone exceeds the eighth of a line left on the large build. The
  decoder's start wait is now three beats at the large build's link rates. A
  faster line-end flush in the encoder is the way left. On the large build at
  288-pixel slices the floor itself, 1.875 x 288 = 540 cycles plus that flush,
  is above two line times of 288 cycles.
- Timing at 480 MHz: synthesis of the full large build meets the clock by its
  estimate of the layout (+66 ps on the encoder, +89 ps on the decoder,
  `make synth`), but these report paths still miss (figures above) and stay
  as they are in this release:
  - The colour-history match, after two attempts. Its pick meets the cycle
    (+161 ps), the match as a whole misses by 115 ps, and it holds 65,299
    cells per engine against the target of 49,248 (57,443 in release 1.0). The
    history after group `n - 3` is complete only in the start cycle of group
    `n`, which leaves one compute cycle for all three pixels, so one matcher
    cannot serve the group's three cycles without changing `hsr_ich` and its
    proofs.
  - The decoder front, after two attempts. The first gave the funnel shifters
    and the rate report their own copies of the content length (-232 to -137
    ps). The second compares the stuffing `u` with fill bounds registered a
    cycle earlier and registers the word count (-127 ps on the RTL of that
    attempt). On the final RTL the word count misses by 240 ps from the rate
    model's queue head, the funnels by 87 ps and the decoder's report to
    fullness by 86 ps. The front laid out on its own closes at both corners.
  - The encoder loop (-61 ps) and the decoder loop (-3 ps). Neither RTL
    changed in this release, and the encoder loop's report slack moved
    between +49 and -91 ps in three runs.
  - The encoder's input-to-register path from `s_axis_tuser` through the
    input skid buffer's pass-through into the splitter (-64 ps), against the
    port budget of 30% of the period. One attempt: with the skid's output
    registered (`OUT_REG`) `make synth.hsr_enc.large` met every input path
    (+92 ps, estimate +48 ps), but the bank hold of each frame start then
    falls on the frame's third beat instead of its second, which breaks the
    port timing of `interface.rst` and the throughput tests (18 cycles of
    ready low in active lines), so it was not kept.

  The rate model's drain stage now forms both limits from registered
  configuration and line terms, and its four stages meet timing in both
  blocks, with both rate-model proofs rewritten for the registered form. The
  balance FIFO pops, the lookahead and the core's stall were redesigned
  (fixed prefetch slots, subtraction beside the compares, a stall registered
  inside the core from its next value) and meet timing.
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
- Gate level (`make gate`) covers the small build only and was last run
  before the colour-history rework.
- Formal: three proofs are bounded. The colour history's distinct entries are
  proved unbounded only at 8 entries of 6-bit pixels; at full size the
  induction step did not finish in 6 minutes, so `ich.history` is bounded at
  12 cycles. `ich.lag` is bounded at 12 and `enc_balance.order` at 12. The
  rate model is proved only at widths below the minimum slice width, where a
  line has four groups and the ramp never resets.
- CI takes 2,523 s on a clean clone with eight cores and an otherwise idle
  machine (the run of release 1.1 on this RTL), against the half-hour aim.
  This is the best figure after two attempts at shortening it (CI below). The
  second attempt's changes were measured one target at a time in CPU seconds,
  and the one CI run of its merged tree was loaded by other work, so no total
  on an idle machine exists for it. The hierarchical verilation of the slice
  engines, which cut the large encoder's compile by three quarters, is not in
  this landing, because it was taken out of a failed CI run before side-by-side
  runs showed that the load, and not the models, had slowed its tests.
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
- `make -C dv test-long` takes several hours; 21 of its 47 tests have not run
  on the small build and none on the large build.
- The rate model computes group 0's drain as a full group when a line has a
  single group. No legal configuration has fewer than 96 groups.
