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
`make formal` and `make coverage`, each with every core of the machine.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops and both builds, Verible format check |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make test` | unit benches and top-level tests on fixed seeds, both builds |
| `make formal` | SymbiYosys proofs |
| `make -C dv test-long` | full-height frames and long runs, not run by CI |
| `make -C dv reset-seeds` | short tests for 16 random initial states on each build |
| `make -C dv flip-seeds` | the bit-flip tests over 20 seeds |
| `make -C dv quality` | PSNR report on the project's and ffmpeg's images |
| `make coverage` | line, branch and cover-point coverage of the suite, both builds |
| `make mutants` | every row of `dv/mutants/mutants.tsv` against its test, not in CI |
| `make synth` | synthesis of both tops of the large build at 480 MHz |
| `make pnr`, `make eq`, `make gate` | layout of the engine units, equivalence of the routed units, gate-level checks (`tools/README.rst`) |

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures.

| figure | large | small | target | measured by |
|---|---|---|---|---|
| input ready during active lines, product geometry, 8 to 18 bpp, noise, text and gradient | 1.0 | 1.0 | 1.0 | `make test` (`throughput_*`, `product_line`) |
| decoder output pixels per clock, no gap inside a line | 8 | 2 | 8 / 2 | `make test` (`throughput_*`) |
| decoder line period with zero horizontal blanking | equal to the source | equal to the source | equal | `make test` (`throughput_*_zero_blanking`, `zero_blanking`) |
| latency, encoder input to decoder output, product timing (largest) | 1.879 lines | 1.677 lines | under 2 | `make test` (`throughput_*_product`) |
| link buffer peak at the exact rate | 7,744 to 70,464 of 524,288 bits | 10,264 to 31,909 of 131,072 bits | no overflow or underflow | `make test` (`throughput_*`) |
| 129/16 bpp over a 3,840-line slice row: link drift | | 0 bits | 0 | `make test` (`rate_129_3840`, small build only, about three minutes) |

The input-ready figure excludes the hold on each frame's first beat while its
configuration bank is loaded. The figures were read from the `measure` lines of
`make -C dv test` on this landing's final RTL: the whole suite on the small
build (137 tests passed, none failed), and on the large build the 77 stream
error and throughput tests (all passed); the rest of the large suite ran in
this landing's CI run before the receive buffer's last fix. `make -C dv test-long`,
where `rate_129_3840` also runs on the large build, did not finish on this
landing's RTL. `make -C dv reset-seeds` passed 32 of 32 runs on each build,
and `make -C dv flip-seeds` (13 bit-flip tests over 20 seeds) 260 of 260 on
the small build, both on the RTL before this landing's decoder merges.

Quality, RGB-domain PSNR from ffmpeg's psnr filter on the nine images of the
quality suite (the project's text, UI, PQ text, gradient, noise and colour
thrash images, and ffmpeg's testsrc2, smptehdbars and mandelbrot), measured by
`make -C dv quality` with the default tables, which this landing keeps:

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
quality run was made in the previous landing. The changes since keep every
chunk bit of a clean stream (the encoder's choice of colour-history entry is
the same rule, picked a cycle later), as `make test` shows against the model.

Synthesis of the large build at the ASAP7 slow corner (RVT, 2,083 ps), macros
as black boxes of their Liberty timing, `make synth.hsr_enc.large` (425 s) and
`make synth.hsr_dec.large` (200 s) on this landing's RTL. The slack is
synthesis's estimate of the layout; the named paths are report slacks with
ideal clocks.

| block | cells | registers | area µm² | macros | slack (estimate) |
|---|---|---|---|---|---|
| `hsr_enc` | 1,223,967 | 180,669 | 232,848 | 104 | +22 ps (met) |
| `hsr_dec` | 471,052 | 81,931 | 121,159 | 112 | -2 ps (missed) |
| one encoder engine | 150,856 | | 28,776 | 13 | |
| of it, the colour-history match | 58,798 | | 7,565 | 0 | |

| named path | report slack |
|---|---|
| encoder loop (`hsr_enc_loop`) | +11 ps |
| encoder colour-history pick, the cycle after the decision (worst reg2reg) | -174 ps |
| encoder decision stage | +98 ps |
| encoder lookahead | -28 ps |
| encoder mux-word model / balance FIFO pops | +19 / +17 ps |
| rate model, report to fullness (enc / dec) | +100 / +154 ps |
| rate model, fullness to QP (enc / dec) | +48 / +161 ps |
| rate model, threshold and bound stages (enc / dec) | -48 / -137 ps |
| decoder loop | +67 ps |
| decoder prefix decode / stuffing | +20 / +96 ps |
| decoder funnel and front (worst reg2reg) | -252 ps |
| decoder colour history | -10 ps |
| decoder input, `s_axis_tvalid` to the receive buffer's head descriptor (in2reg) | -191 ps |
| balance FIFO, rate buffer, receive buffer macro inputs | +414, +946, +274 ps |
| chunk packer in / out, demux in / out | +465 / +597, +504 / +159 ps |

One decoder engine (the units of `make pnr`) is 64,437 cells and 15,836 µm².

Layout, equivalence and gate level: `tools/README.rst` holds the tables of
`make pnr` (unit by unit, large-build sizes), `make eq` and `make gate`. All
ten units of one encoder and one decoder engine route with every net routed,
no router DRC violation and no negative setup or hold slack at either corner
(`make -k -j3 pnr PNR_CORES=1 PNR_SYNTH_THREADS=1`, this landing's RTL).

Formal proofs, `make formal` (times from a CI run of this landing's RTL
before its last receive-buffer fix, on a machine with other jobs running;
CI allows 1,500 s a run):

| run | unit and property | engine | depth | result |
|---|---|---|---|---|
| `rate_ctrl.coarse` | `hsr_rate_ctrl`: exact slice budget, `0 <= F <= M` | abc pdr | unbounded | pass (423 s) |
| `rate_ctrl.free` | the same with free groups possible | smtbmc | 14 | pass (106 s) |
| `enc_balance.occupancy` | `hsr_enc_balance`: no overflow or underflow at its 192 words, any RAM data | k-induction | unbounded | pass (5 s) |
| `enc_balance.order` | `hsr_enc_balance`: bits in order, zero padding | smtbmc | 12 | pass (224 s) |
| `ich.history` | `hsr_ich`: valid entries distinct, move to front | smtbmc | 12 | pass (58 s) |
| `ich.order` | `hsr_ich`: pending pixels applied in order | k-induction | unbounded | pass (4 s) |
| `ich.lag` | `hsr_ich`: lookups see the history of group `n - 3` | smtbmc | 12 | pass (16 s) |
| `fifo.depth3`, `fifo.depth4` | `hsr_fifo`: count, flags, order | k-induction | unbounded | pass (1 s, 2 s) |
| `enc_ratebuf` | `hsr_enc_ratebuf`: lines held within the macro's words, no read of an unwritten line, one chunk end pending | k-induction | unbounded | pass (31 s) |
| `dec_rxbuf.bmc` | `hsr_dec_rxbuf`: beats held within the macros' 256 words, every head read and read-ahead of a written beat | abc bmc3 | 14 | pass (40 s) |

The receive buffer's proof assumes that every chunk is one slice line of
`B(L)` bits in `ceil(B(L) / 256)` beats with `1 <= B(L) <= 23040`, the rate
model's line budget; this ties the buffer's bound to the rate model. The rate
buffer's proof assumes that a chunk stays open at least four cycles, which
every slice line of the minimum width exceeds.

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
| small (suite) | `hsr_dec` | 95.9% (518 of 540) | 96.6% (622 of 644) |
| large (45 tests) | `hsr_enc` | 97.9% (596 of 609) | 96.8% (767 of 792) |
| large (45 tests) | `hsr_dec` | 95.7% (511 of 534) | 96.7% (619 of 640) |

These figures come from the CI run of this landing before the receive
buffer's last fix, in which the four `tlast`/`tkeep` tests stopped early at
the head-copy assertion; every cover property was hit. The coverage build took
833 s and its run 365 s on eight cores with other jobs running.

Mutants (deliberate test bugs applied to copies of `rtl/`), table
`dv/mutants/mutants.tsv`, `make mutants`: 30 rows, every one
run on this landing's RTL: 25 killed by the test their row names, M11, M27 and
M30 proved equivalent (`dv/mutants/equiv.py`, run again by `make mutants`),
and M06 and M20 waived with their reasons. `make mutants MUTANT_JOBS=4` took
1,583 s on eight cores with other jobs running, and the five rows of the
decoder front, whose bench needed the fix of this landing's last commits,
103 s more.

CI (`bash .ci/run`) took about 75 minutes on this machine's eight cores with
other jobs running, in the run of this landing before the receive buffer's
last fix: lint 74 s, elab 3 s, test 2,691 s (of which the unit benches, built
one after another, about 20 minutes), formal 424 s and coverage 1,224 s, above
the half hour that CI aims at.

## Known issues

This is release 0.9 (`VERSION` reads `0x00000009`), not 1.0: the mutant runs
are not in CI, the routed encoder core is not yet proved equal to its RTL, and
timing at 480 MHz is missed on the report paths below. Each line is a missed
target, a weakness or a check not yet made, with its reason.

- Latency is under two line times only at product timing. With zero
  horizontal blanking, where the line time is the 960 active cycles, the
  large build's throughput tests reach 2.18 line times
  (`throughput_288_text_zero_blanking`), and the small build's
  `zero_blanking` test 3.40. The suite checks the two-line bound only at
  product timing (`product_line`, `throughput_*_product`).
- Timing at 480 MHz is not met (`make synth`, large build, this landing's
  RTL). The encoder meets the layout estimate with 22 ps to spare and the
  decoder misses it by 2 ps. Report paths that fail, each after its second
  attempt:
  - the encoder's colour-history pick (-174 ps), which carries the chosen
    entry's 38-bit pixel through the 32-way tree. The index alone meets the
    clock (+39 ps on the small build), so a copy of the entries read by the
    registered index is the next step;
  - the decoder's funnel and front (-252 ps), from the front's `drop_len_s1`,
    which drives about 130 loads per bit, into the consume request;
  - the rate model's threshold and bound stages (-48 ps enc, -137 ps dec).
    A registered form of their configuration terms broke the free-coding
    proof and was taken back;
  - the encoder lookahead (-28 ps) and the decoder colour history (-10 ps).
  The decoder's input path from `s_axis_tvalid` through the demux's accept to
  the receive buffer's head descriptor (in2reg, -191 ps) is new in this
  landing, where the head descriptor moved into flops and the damaged-chunk
  flag was added; it has had no attempt. Registering the demux's beat before
  the buffer write is the likely fix.
- The colour-history match is 58,798 of the encoder engine's 150,856 cells
  (`make synth.hsr_enc.large`), down from 98,496: 40% less, not the half that
  was the target. The qualifying entry is now chosen in the cycle after the
  decision by a masked 32-way minimum; the per-entry distortion and qualifying
  QP of the first stage are most of what remains. Spreading that first stage
  over the group's three cycles is the way left to half.
- Equivalence (`make eq`): nine of the ten routed units are proved equal to
  their RTL. For `hsr_enc_core` the proof ended undecided (exit 2,
  a failure of `make eq`) after about 2,750 s on this landing's core, as it
  did after 2,034 s on the core before the colour-history change. The checker
  found no relation between the registers and asks for the reset to be named
  (`rst_n=0`), which was not tried. The routed core is not proved equal to
  its RTL.
- Layout (`make pnr`): three units end with less hold slack at the fast
  corner than the flow's 20 ps margin, all of it positive (lowest 15.9 ps,
  `hsr_enc_ratebuf`). The macro offsets of the register-file units were found
  by trial runs. The ports of each unit are timed from one of its own
  register clock pins.
- Gate level (`make gate`): the synthesized small-build encoder and decoder
  pass `basic_rgb8` and leave reset from unknown state with every control
  output known, on this landing's RTL before the receive buffer's last fix.
  The large build is not simulated at gate level, and one test is all that
  runs on the netlists.
- Formal: the colour history's distinct-entries proof (`ich.history`) is bounded at
  12 cycles: its induction step, with 32 entries of 38 bits, did not finish in
  10 minutes with yices, boolector or abc pdr. The free rate model is bounded
  at 14 cycles (abc pdr reached frame 32 of 651 latches in 10 minutes), the
  balance FIFO's bit order at 12 and `ich.lag` at 12. The receive buffer's
  proof is bounded at 14 cycles, because pdr and k-induction did not finish;
  at that depth it does not reach a full buffer, and its bounded run does
  not assert the head-descriptor copy, which only the checker checks in
  simulation. The rate model is proved only at widths below the minimum
  slice width.
- Mutants are not in CI yet. CI without them took about 75 minutes on this
  machine with other jobs running and a full mutant run about 28 minutes,
  which would leave less than 20 minutes of CI's 120-minute limit, so they
  were left out of this landing's CI. Mutant rows whose text repeats in a file
  go stale on any line shift, and the run then fails until the row is
  re-anchored. M28 is killed only by `bp_edge_offsets`; `bp_text` and
  `bp_left_edge` pass with the far reference of block prediction wrongly
  selected.
- Coverage: the large build runs a 45-test selection, and `rate_129_3840`
  runs without the coverage counters only. No test reaches 13 lines and 25
  branches of the encoder and 22 lines and 22 branches of the decoder on the
  small build (`build/tb/coverage/small.report.txt`), among them the front's
  row error at a line's last group and the decoder's high-side clamps. Each
  cover module sees only its own block's reset, so the "reset alone" points
  rely on the tests' construction. BP offsets 3, 6 and 9 at the left edge are
  never chosen by the encoder (each ties with a smaller offset); the decoder
  is driven with them by `bp_left_edge_offsets`.
- Stream errors: after a chunk whose `tlast` or `tkeep` disagrees with
  `B(L)`, the damaged flag is stored one cycle before the chunk can count as
  complete, and nothing checks that margin directly. No test combines a
  damaged chunk with a frame abort, a slice height other than 2, or a damaged
  line that also has a syntax error. The row-end tests
  (`err_tlast_missing_row_end`, `err_tkeep_extra_row_end`) would also pass on
  a decoder that never fills.
- `FRAME_COUNT` wrapping is not tested. A W1C write meeting a new event on
  `SLICE_ERR` itself cannot be seen at the ports; the meeting is tested on
  `STATUS`.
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
- `make elab` passes with three warnings on the encoder: tables of 15 entries
  indexed by a 4-bit size in `hsr_enc_sizes`. The sizes never reach 15.
- `make -C dv/unit/dec_abort traffic` (4 of 4 pass on the small build) forces
  the decoder's internal abort and the demux reset, so it overrides the real
  input-side abort. It is not part of `make test`.
- `make -C dv test-long` did not finish on this landing's RTL: `full_frame`
  (2,560 lines) was still running after 15 minutes of CPU time when the run was
  stopped.
- The rate model computes group 0's drain as a full group when a line has a
  single group. No legal configuration has fewer than 96 groups.
