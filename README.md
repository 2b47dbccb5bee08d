# Hisar-DSC

Hisar-DSC is a line-based display stream codec for an XR headset's display
link: an encoder `hsr_enc` and a decoder `hsr_dec` in SystemVerilog, with a
bitstream of our own. It codes 8-, 10- and 12-bit RGB and YCbCr 4:4:4 at 8 to
18 bits per pixel in 1/16 steps, with up to eight slice engines that each code
one pixel per clock. It uses the YCoCg-R transform, median-adaptive
prediction, block prediction over offsets of 1 to 9, a 32-entry indexed colour
history, a fullness-driven QP with flatness and activity terms, three
substreams interleaved in 48-bit mux words, and a 1/16 bpp drain accumulator.
It is not VESA DSC and is not compatible with it.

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
| `make -C dv reset-seeds` | reset and abort tests over random initial states on each build |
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
| latency, encoder input to decoder output, product timing (largest) | 1.860 lines | 1.676 lines | under 2 | `make test` (`throughput_*_product`, `product_line`) |
| latency with zero horizontal blanking (largest) | 2.159 lines of 960 cycles, 2.510 of 288 | 2.451 lines of 288 cycles | under 2, missed | `make test` (`throughput_*_zero_blanking`, `zero_blanking_latency`) |
| link buffer peak at the exact rate | 7,744 to 70,464 of 524,288 bits | 10,264 to 31,909 of 131,072 bits | no overflow or underflow | `make test` (`throughput_*`) |
| 129/16 bpp over a 3,840-line slice row: link drift | | 0 bits | 0 | `make test` (`rate_129_3840`, small build only, 706 s in CI) |

The input-ready figure excludes the hold on each frame's first beat while its
configuration bank is loaded. The figures were read from the `measure` lines
of `make test` in the CI run of this landing's final RTL, where the top-level
suite passed 275 tests on the two builds with 14 listed known failures and
the five unit benches passed. Every
throughput test checks the two-line latency bound; on the large build the
twelve zero-blanking throughput tests and `zero_blanking_latency` miss it and
are listed as known failures, as is `zero_blanking_latency` on the small
build.

Seeds beyond the suite's own, on the RTL before this landing's last two
decoder changes (the demux's input FIFO and its event timing) and the
encoder's size tables: `make -C dv soak` passed 840 of 840 runs on the small
build (30 tests, seeds 5003 to 5030) and 240 of 240 on the large build (seeds
5003 to 5010); with `SOAK_SUITE=long` the long suite's random and mode tests
passed 160 of 160 (small, seeds 6001 to 6008) and `random_long_*` 16 of 16
(large, seed 6001). Those soak runs predate the random tests' draws from
their seeds, so they moved images, stalls, flipped bits and start states over
the suite's fixed configurations. Each soak seed now also draws the random
tests' configurations, tables included. `make -C dv reset-seeds` with the
twelve reset and abort tests passed 384 of 384 on the small build (seeds 17 to 48) and 192 of 192 on
the large build (seeds 17 to 32). In `make -C dv test-long` on the small
build 26 of 47 tests ran and passed, among them `full_frame` (2,560 lines,
latency 1.841 lines, 1,151 s) and four 2,560-line throughput tests; the other
21 were not run.

Quality, RGB-domain PSNR from ffmpeg's psnr filter on the nine images of the
quality suite (the project's text, UI, PQ text, gradient, noise and colour
thrash images, and ffmpeg's testsrc2, smptehdbars and mandelbrot), measured by
`make -C dv quality` with the default tables:

| build | source | rate | median dB | min dB | target |
|---|---|---|---|---|---|
| large | 8-bit | 8 bpp | 49.64 | 14.38 | missed (minimum) |
| large | 10-bit | 10 bpp | 55.99 | 16.30 | missed (minimum) |
| small | 8-bit | 8 bpp | 49.36 | 14.25 | missed (minimum) |
| small | 10-bit | 10 bpp | 52.89 | 17.09 | missed (minimum) |

Images below 30 dB at the target points: white noise (14.3 to 17.1 dB) and the
33-colour thrash image (16.1 to 18.2 dB), whose content carries more
information than 3:1 allows. Mandelbrot at 8 bpp codes at 30.8 dB (large) and
33.2 dB (small). The report also prints PSNR against slice width at 8 bpp. The
quality run was made two landings ago. The changes since keep every chunk bit
of a clean stream, as `make test` shows against the model.

Synthesis of the large build at the ASAP7 slow corner (RVT, 2,083 ps), macros
as black boxes of their Liberty timing, `make synth.hsr_enc.large` (399 s) on
the final RTL and `make synth.hsr_dec.large` after the decoder front's timing
change (1,227 s on a machine loaded by other jobs, 291 s for the same RTL
before the change). The slack is synthesis's estimate of the layout; the named
paths are report slacks with ideal clocks.

| block | cells | registers | area µm² | macros | slack (estimate) |
|---|---|---|---|---|---|
| `hsr_enc` | 1,212,429 | 180,773 | 231,744 | 104 | -100 ps (missed) |
| `hsr_dec` | 473,342 | 82,569 | 121,443 | 112 | -29 ps (missed) |
| one encoder engine | 149,511 | | 28,637 | 13 | |
| of it, the colour-history match | 57,443 | | 7,418 | 0 | |
| one decoder engine | 56,616 | | 14,810 | 14 | |

| named path | report slack |
|---|---|
| encoder loop (`hsr_enc_loop`) | +31 ps |
| encoder colour-history pick, the cycle after the decision (worst reg2reg) | -252 ps |
| encoder decision stage | +100 ps |
| encoder lookahead | -14 ps |
| encoder mux-word model / balance FIFO pops | +39 / -108 ps |
| rate model, report to fullness (enc / dec) | +48 / +400 ps |
| rate model, fullness to QP (enc / dec) | -5 / +150 ps |
| rate model, threshold and bound stages (enc / dec) | -29 / -66 ps |
| decoder loop | +54 ps |
| decoder prefix decode / stuffing | +31 / +261 ps |
| decoder funnel and front | -137 ps |
| decoder colour history | +24 ps |
| balance FIFO, rate buffer, receive buffer macro inputs | +299, +1,014, +197 ps |
| chunk packer in / out, demux in / out | +554 / +640, +434 / +279 ps |

The estimate's worst encoder path runs from the mux-word model's stall flop
to the core's stall input (-100 ps). The decoder's runs from the register
bank to the front's configuration port, at the border of a kept module
(-29 ps); inside the modules the estimate meets the clock with 20 ps to spare,
its latest path being the stuffing share into a funnel's word request.

The decoder front's worst path (-137 ps) starts in the rate model's queue of
groups in flight and runs through the report's stuffing share into the word
request of a funnel. The decoder's worst reg2reg path (-284 ps) lies in the
back end, from the pixel position (`x_q`) to its first prediction stage
(`bc_dq_s1`), whose RTL did not change. In the run before the front's
change the same path was at -107 ps and the front's at -232 ps.

The colour-history pick was reworked after these figures, and the large build
has not been synthesized since. On the small build, `make synth.hsr_enc.small`
(381 s) gives the match 65,667 cells per engine against 58,054 before the
rework, and report slacks of +75 ps for the pick (`enc_ich_pick`, -145 ps
before) and -134 ps for the whole match (`enc_ich_match`), whose worst path is
now the distortion sum of the cycle after the start. The match still has one
unit per pixel, which misses the target of 49,248 cells per engine. The small
build's figures for the match differ from the large build's by about 1% (58,054
against 57,443 before the rework), although the module is the same.

Layout, equivalence and gate level: `tools/README.rst` holds the tables of
`make pnr` (unit by unit, large-build sizes), `make eq` and `make gate`. All
ten units of one encoder and one decoder engine route with every net routed,
no router DRC violation and no negative setup or hold slack at either corner,
and `make eq` proves all ten routed netlists equal to their RTL. `make gate`
passes on the small build's synthesized encoder and decoder of the final RTL:
`basic_rgb8`, and every control output known after reset from unknown state.

Formal proofs, `make formal` (times from the CI run of the final RTL, beside
the other lanes; a run fails past 2,700 s):

| run | unit and property | engine | depth | result |
|---|---|---|---|---|
| `rate_ctrl.coarse` | `hsr_rate_ctrl`: exact slice budget, `0 <= F <= M` | abc pdr | unbounded | pass (1,350 s) |
| `rate_ctrl.free` | the same with free groups possible | smtbmc | 14 | pass (377 s) |
| `enc_balance.occupancy` | `hsr_enc_balance`: no overflow or underflow at its 192 words, any RAM data | k-induction | unbounded | pass (17 s) |
| `enc_balance.order` | `hsr_enc_balance`: bits in order, zero padding | smtbmc | 12 | pass (790 s) |
| `ich.history` | `hsr_ich`: valid entries distinct, move to front, with the induction invariants | smtbmc | 12 | pass (175 s) |
| `ich.history_small` | the same at 8 entries of 6-bit pixels | abc pdr | unbounded | pass (223 s) |
| `ich.order` | `hsr_ich`: pending pixels applied in order | k-induction | unbounded | pass (12 s) |
| `ich.lag` | `hsr_ich`: lookups see the history of group `n - 3` | smtbmc | 12 | pass (36 s) |
| `fifo.depth3`, `fifo.depth4` | `hsr_fifo`: count, flags, order | k-induction | unbounded | pass (4 s, 4 s) |
| `enc_ratebuf` | `hsr_enc_ratebuf`: lines held within the macro's words, no read of an unwritten line, one chunk end pending | k-induction | unbounded | pass (77 s) |
| `dec_rxbuf.head` | `hsr_dec_rxbuf`: the head descriptor's copy equals its entry in every field, with the padding and damaged-flag forwarding | k-induction | unbounded | pass (7 s) |
| `dec_rxbuf.bound` | `hsr_dec_rxbuf`: beats held within the macros' 256 words, every head read and read-ahead of a written beat | k-induction (bitwuzla) | unbounded | pass (40 s) |
| `dec_rxbuf.full` | `hsr_dec_rxbuf`: a full buffer is reached under the same assumptions (witness) | abc bmc3 | 264 | pass (35 s) |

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
90% per block required). The small build runs the whole suite except
`rate_129_3840`, the large build a selection of 45 tests
(`COVERAGE_LARGE_TESTS` in `dv/Makefile`). Exclusions, each with its reason,
are in `dv/coverage_exclusions.tsv` and cover only the cover modules, the
checkers and the macro simulation models.

| build | block | lines | branches |
|---|---|---|---|
| small (suite) | `hsr_enc` | 97.9% (599 of 612) | 96.9% (769 of 794) |
| small (suite) | `hsr_dec` | 95.9% (520 of 542) | 96.6% (628 of 650) |
| large (45 tests) | `hsr_enc` | 97.9% (596 of 609) | 96.8% (767 of 792) |
| large (45 tests) | `hsr_dec` | 95.7% (513 of 536) | 96.4% (623 of 646) |

These figures come from the CI run of the final RTL, in which every cover
property was hit. The coverage build took 777 s and its run 1,055 s, beside
the other lanes.

Mutants (deliberate test bugs applied to copies of `rtl/`), table
`dv/mutants/mutants.tsv`, `make mutants`: 30 rows, every one run in CI on
the final RTL: 25 killed by the test their row names, M11, M27 and M30
proved equivalent (`dv/mutants/equiv.py`, run again by `make mutants`), and
M06 and M20 waived with their reasons. M28 is now killed by `bp_far_offsets`
(runs of seven to nine colours away from the left edge). The mutant lane took
1,832 s with eight jobs; 505 of 778 of its compiles hit the compiler cache
in an earlier run with four jobs. Each row is now found by its text and its
occurrence in the file, and `make mutants` first checks that every row still
resolves to its line (`dv/mutants/anchors.py`).

CI (`bash .ci/run` on a clean clone, eight cores): the run of the final RTL took 2,020 s from
start to end, above the half hour that CI aims at. The lanes' own times,
each measured beside the others: lint 228 s, elab 8 s, formal 782 s, then
test 2,008 s (the unit benches run beside the top-level suite; the longest
are `enc_input` at 1,963 s and `rate_129_3840` at 706 s), coverage 1,861 s
and mutants 1,832 s. Before the lanes, CI without the mutants took 3,972 s.

## Known issues

This is release 1.0 (`VERSION` reads `0x00010000`). Every feature of the
requirements is built and tested at the top level; lint, elab, test, formal,
coverage and mutants pass in CI, `make pnr` routes every unit clean and
`make eq` proves every routed unit equal to its RTL. Each line below is a
missed target, a weakness or a check not made, with its figure and reason.
None is a known data corruption or hang.

- Latency is under two line times only with blanking. With zero horizontal
  blanking, where the line time is the active cycles alone, the large build
  measures 2.108 to 2.159 line times of 960 cycles in its twelve
  `throughput_*_zero_blanking` tests, and `zero_blanking_latency` (288-pixel
  slices, the link starting with the first complete chunk) 2.510 on the
  large build and 2.451 on the small; these 14 tests are listed known
  failures. These figures are with `START_BITS` set from the link rate and
  the raster start without its former margins, which took 0.02 to 0.07 line
  times off the release figures (product timing: 1.834 to 1.860 on the
  large build, from 1.880). A chunk leaves only when its slice line is
  complete and the link sends the line's chunks one after another, so a
  line's last slice starts decoding 1.875 line times (large) or 1.5 (small)
  after its first pixel arrived. The encoder then adds about 136 cycles from a
  slice's last pixel to its complete chunk, most of it the mux-word model's
  run through the line's last 120 groups at one group a cycle, which alone
  exceeds the eighth of a line left on the large build. The decoder's start
  wait is three beats at the large build's link rates but about 116 cycles on
  the small build's 288-pixel test, whose link brings 20 bits a cycle. The small build's zero-blanking throughput tests stay below
  1.80 line times of 1,281 cycles (1.798), and `zero_blanking_product` in the long
  suite reached 1.997.
- Synthesis of the decoder after the `START_BITS` and `UNDERRUN` change
  (`make synth.hsr_dec.large`) was compared with the release RTL synthesized
  on the same machine the same day. No named path fails that passed before,
  and the failing ones improved (rate model bound stage -87 to -41 ps, funnel
  and front -232 to -190 ps). Others lost slack in logic that the change does
  not touch and stay positive: decoder loop +78 to +2 ps, prefix decode +52 to
  +0.5 ps, rate model limit +216 to +61 ps, demux in +606 to +501 ps, and the
  APB input group +150 to +21 ps, which now decodes one more shadowed word.
  The estimate went from +104 ps to -1 ps, with its worst path across the
  front's border into the receive buffer's head descriptor. The release's own
  run had given -31 ps, so part of this is synthesis's spread, but the loss is
  not shown to be noise.
- Timing at 480 MHz is not met in synthesis of the full large build
  (`make synth`, final RTL): the estimate misses by 100 ps on the encoder and
  31 ps on the decoder, and the report paths in the table above that fail
  stay after their second attempts. The same logic gave different figures in
  the previous landing's run (encoder estimate +22 ps, colour-history pick
  -174 ps, balance FIFO pops +17 ps, decoder funnel -252 ps), so part of the
  spread is synthesis's own. The colour-history pick carries the chosen
  entry's 38-bit pixel through the 32-way tree; a copy of the entries read by
  the registered index is the next step. The decoder's funnel and front fail
  from the front's `drop_len_s1`, which drives about 130 loads per bit. The
  engines laid out unit by unit (`make pnr`) meet 480 MHz with positive slack
  at both corners.
- The figures of the synthesis tables are those of the release RTL. Since
  then the rate model's drain stage forms its limits from registered terms,
  the core registers the mux-word model's stall from its next value, the
  balance FIFOs keep their prefetched words in fixed slots and the lookahead
  forms the median residual beside its compares. `make synth.hsr_enc.large`
  on that RTL (before the balance FIFO's last change, a case on its room
  flags) estimated -0 ps, the worst path in the colour-history pick. Its list
  of endpoints gives the rate model's bound and limit stages +174 and +336 ps,
  its QP stage +90 ps, the lookahead +80 ps, the balance FIFO pops +124 ps,
  the mux-word model +190 ps and paths from the core's stall register +918
  ps. The loop's left-neighbour recurrence fell to -80 ps in that run without
  a change of its own. The run's path tables and
  `make synth.hsr_dec.large` were not taken.
- Formal after the rate model's change: `make formal.rate_ctrl.free` passed
  (390 s) and `enc_balance.occupancy` and `enc_balance.order` passed on the
  new balance FIFO, but `rate_ctrl.coarse` had not finished. Its abc pdr
  engine had proved three of the nine properties after about 7,100 s of its
  own time, on a machine loaded by other jobs, against 420 s for the whole
  proof alone on the release RTL. The drain stage reads three more per-line
  terms registered from the line budget, and the proof may need them related
  to the budget by invariants of the environment.
- The colour-history match is 57,443 of the encoder engine's 149,511 cells
  (`make synth.hsr_enc.large`), down from 98,496: 42% less, not the half that
  was the target. Spreading its first stage (per-entry distortion and
  qualifying QP) over the group's three cycles is the way left to half.
- Layout (`make pnr`): four units end with less hold slack at the fast
  corner than the flow's 20 ps margin, all of it positive (lowest 15.9 ps,
  `hsr_enc_ratebuf`). The macro offsets of the register-file units were found
  by trial runs. The ports of each unit are timed from one of its own
  register clock pins.
- Gate level (`make gate`) covers the small build only, with one test on the
  netlists. The large build's eight encoder engines are not simulated at gate
  level.
- Formal: four proofs are bounded. The colour history's distinct entries are
  proved unbounded only at 8 entries of 6-bit pixels; at full size the
  induction step did not finish in 6 minutes, so `ich.history` is bounded at
  12 cycles. `ich.lag` is bounded at 12 (abc pdr at the reduced size reached
  frame 26 in 10 minutes), `rate_ctrl.free` at 14 (its induction needs
  invariants not yet written) and `enc_balance.order` at 12. The rate model
  is proved only at widths below the minimum slice width.
- CI takes 2,020 s on eight cores, above the half-hour aim. The `enc_input`
  unit bench (1,963 s) and the coverage and mutant lanes (about 1,850 s each)
  set the length.
- A mutant row is found by its text and its occurrence in its file. A copy of
  that text added or removed above the row would move it to another copy, so
  `make mutants` fails on a moved row whose file gained or lost a copy until
  the row is checked and re-anchored.
- Coverage: no test reaches 13 lines and 25 branches of the encoder
  and 22 lines and 22 branches of the decoder on the small build
  (`build/tb/coverage/small.report.txt`), among them the front's row error at
  a line's last group and the decoder's high-side clamps. Each cover module sees only its own block's reset,
  so the "reset alone" points rely on the tests' construction. BP offsets 3,
  6 and 9 at the left edge are never chosen by the encoder (each ties with a
  smaller offset); the decoder is driven with them by `bp_left_edge_offsets`.
  No cover point shows that the demux's input FIFO fills or that an abort
  waits for it.
- Stream errors: after a chunk whose `tlast` or `tkeep` disagrees with
  `B(L)`, the receive buffer's damaged flag is stored one cycle after the
  beat enters the buffer, before the chunk can count as complete, and
  nothing checks that margin directly. In the main testbench's backpressure
  tests the decoder never drops `s_axis_tready` inside a chunk; mid-chunk
  stalls on the decoder side come only from the link withholding `tvalid`.
- `FRAME_COUNT` wrapping is not tested: it needs 2^32 frames of at least 288
  cycles. A W1C write meeting a new event on `SLICE_ERR` itself cannot be seen
  at the ports; the meeting is tested on `STATUS`.
- Quality: white noise and the 33-colour thrash image code below 30 dB at the
  target points. Mandelbrot at 8 bpp clears 30 dB by 0.8 dB on the large
  build, and the tables were tuned on the suite's own images. At 8 bpp,
  slices from 288 to 480 pixels still code poorly (mandelbrot 16 to 22 dB,
  text 27.8 dB at 288), because each line must end about 565 bits below its
  start.
- The minimum slice width is 288 (`rate_control.rst`), raised from 192, where
  every group of a line was forced coarse at 8 bpp.
- A short input line holds `s_axis_tready` low while the encoder completes it,
  up to 959 cycles on the large build. The encoder's `s_axis_tready` depends
  combinationally on `s_axis_tuser`.
- The random tests of `make test` have at most 4 lines and those of the long
  suite at most 64. Their drawn tables keep each `RC_OFS` within 8 of its
  default and `RC_TH` ascending.
- `make -C dv test-long` takes several hours; 21 of its 47 tests have not run
  on the small build and none on the large build.
- The rate model computes group 0's drain as a full group when a line has a
  single group. No legal configuration has fewer than 96 groups.
