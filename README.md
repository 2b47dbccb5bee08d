# Hisar-DSC

Hisar-DSC is a line-based display stream codec for an XR headset's display
link. It consists of an encoder `hsr_enc` and a decoder `hsr_dec` in
SystemVerilog, joined by a constant-rate link, with a bitstream of our own.
The encoder cuts each raster line into up to eight slices, codes every slice
in its own engine at one pixel per clock and sends one chunk of exactly the
slice line's bit budget per slice and line. The decoder returns the pixels in
raster order at the full beat rate. It is not VESA DSC and is not compatible
with it.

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

## Features

- 8-, 10- and 12-bit RGB and YCbCr 4:4:4 at 8 to 18 bits per pixel in 1/16 steps, with up to eight slice engines per block.
- YCoCg-R transform, median-adaptive prediction, block prediction over offsets of 1 to 9 and a 32-entry indexed colour history.
- QP from 16 fullness regions with flatness and activity terms, three substreams in 48-bit mux words and a 1/16 bpp drain accumulator.
- A CRC-32C in the last 32 bits of every chunk (`FORMAT.CRC_EN`, on after reset), so a corrupted, lost, repeated or misrouted chunk is flagged as an error of its own slice.
- A decoder start threshold set from the link rate (`START_LEVEL.START_BITS`), and a raster output that holds its stream and flags `UNDERRUN` rather than send a pixel that was not decoded in time.
- Shadowed APB4 registers that take effect at start of frame, an interrupt on each block, and registered output ports with no input-to-output path.

## Builds

| parameter | large | small |
|---|---|---|
| `NUM_SLICES` | 8 | 2 |
| `PIXELS_PER_BEAT` | 8 | 2 |
| `MAX_SLICE_WIDTH` | 960 | 1280 |
| largest line | 7680 | 2560 |

The parameter defaults give the large build. The small build overrides the
three parameters at the top. `VERSION` reads `0x00010002` (release 1.2).

## Documents

| document | contents |
|---|---|
| `doc/architecture.rst` | units, pipelines, memories, flow control, budgets |
| `doc/bitstream.rst` | every bit on the link |
| `doc/rate_control.rst` | rate model, QP, coarse rule, default tables |
| `doc/interface.rst` | ports, registers, stream errors, resets |
| `doc/verification.rst` | testbench, test plan, cover points, proofs, mutants |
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
| `make synth` | synthesis of both tops of the large build at 480 MHz, failing when the estimate misses the clock |
| `make pnr`, `make eq`, `make gate` | layout of the engine units and crossing wrappers, equivalence of the routed units, gate-level checks (both tops, and the wrappers started from unknown state) |

The tools, their versions and the step each one runs are in `tools/README.rst`.

## Measured results

Every figure was measured on the RTL of this landing, which repairs release
1.2 and keeps its bitstream and `VERSION` (`0x00010002`). Rows that name an
earlier landing were not run again and say so. Targets are the requirements'
figures.

| figure | result | target | make target |
|---|---|---|---|
| input ready during active lines, product geometry, 8 to 18 bpp, noise, text and gradient | 1.0 on both builds | 1.0 | `make test` (`throughput_*`, `product_line`) |
| decoder output pixels per clock, no gap inside a line | 8 (large), 2 (small) | 8 / 2 | `make test` (`throughput_*`) |
| decoder line period with zero horizontal blanking | equal to the source on both builds | equal | `make test` (`throughput_*_zero_blanking`, `zero_blanking`) |
| latency, encoder input to decoder output, product timing (largest) | 1.854 line times (large), 1.676 (small) | under 2 | `make test` (`throughput_*_product`, `product_line`) |
| latency with zero horizontal blanking (largest) | 2.169 line times of 960 cycles and 2.580 of 288 (large), 2.521 of 288 (small) | under 2, missed | `make test` (`throughput_*_zero_blanking`, `zero_blanking_latency`) |
| link at the exact rate started by the frame's first chunk beat, content with noise tails, 8 to 18 bpp | no underflow, least margin 1 cycle | no overflow or underflow | `make test` (`link_start_*`) |
| link buffer peak at the exact rate | 7,744 to 69,668 of 524,288 bits (large), 10,264 to 31,673 of 131,072 (small) | no overflow or underflow | `make test` (`throughput_*`) |
| link drift over a 3,840-line slice row at 129/16 bpp | 0 bits (small build only) | 0 | `make test` (`rate_129_3840`) |
| line-end flush, every chunk | 159 cycles, 166 for slice 0 of a frame's first line (large), 154 and 155 (small), whatever the content | the bound of `architecture.rst` (Budgets, Line-end flush) | `make test` (`flush_*`) |
| top-level suite, both builds | 423 passed, 14 listed known failures on latency alone (the zero-blanking points), every unit bench (the crossing wrappers' four-state start among them) and the model's self-test passed | all pass | `make test` |
| proofs | 24 of 24 runs pass, 5 of them bounded (`verification.rst`, Proof results) | all pass | `make formal` |
| line and branch coverage per block | 95.8% to 96.9% (`verification.rst`, Coverage) | 90% | `make coverage` |
| mutants, 73 rows | 64 killed, 7 proved equivalent, 2 waived | at most 2 waived | `make mutants` |
| random reset state, 2 tests, seeds 1 to 16, both builds | 64 of 64 | all pass | `make -C dv reset-seeds` |
| bit flips, 19 tests, seeds 1001 to 1020, both builds, previous landing | 760 of 760 | all pass | `make -C dv flip-seeds` |
| synthesis timing estimate at 480 MHz, slow corner | +20 ps (`hsr_enc`), +140 ps (`hsr_dec`); small build +36 ps and +0 ps | no negative slack | `make synth`, `make synth.TOP.small` |
| layout of every unit at both corners | no router DRC violation, no negative setup or hold slack, every port budget pair within one period (`tools/README.rst`) | all clean | `make pnr`, `make pnr-summary` |
| equivalence of every routed unit | equivalent | equivalent | `make eq` |
| gate-level checks, both builds | reset check and `basic_rgb8` passed, and the crossing wrappers' netlists left reset from unknown state | pass | `make gate` |
| PSNR, 8-bit sources at 8 bpp, median (lowest image), previous landing | 49.64 (14.47) dB large, 49.36 (14.36) small | median 40 dB, each image 30 dB (missed) | `make -C dv quality` |
| PSNR, 10-bit sources at 10 bpp, median (lowest image), previous landing | 55.99 (16.21) dB large, 52.89 (17.07) small | median 40 dB, each image 30 dB (missed) | `make -C dv quality` |

The input-ready figure excludes the hold while each frame's configuration bank
is loaded, which falls on the frame's second beat. The PSNR figures hold for
this RTL because the bitstream did not change. The quality suite has nine
images (the project's text, UI, PQ text, gradient, noise and colour thrash, and
ffmpeg's testsrc2, smptehdbars and mandelbrot), coded with the default tables
and `CRC_EN = 1`. The CI times of this landing are those that `.ci/run`
prints.

### Synthesis

Synthesis runs at the ASAP7 slow corner (RVT, 2,083 ps) with the macros as
black boxes of their Liberty timing (`make synth.hsr_enc.large`,
`make synth.hsr_dec.large`). Timing is signed off by this estimate, which
counts buffering, wires and the clock tree, and by the post-route slacks of
`make pnr`.

| block | cells | registers | area µm² | estimate |
|---|---|---|---|---|
| `hsr_enc` | 1,206,772 | 202,592 | 232,703 | +20 ps |
| `hsr_dec` | 496,105 | 88,241 | 125,029 | +140 ps |

The named paths of the synthesis report (slacks before repair, for the
designers) are listed in `tools/README.rst`. `make in2out.hsr_enc.large` and
`make in2out.hsr_dec.large` list no path from an input port to an output port.
Layout, equivalence and gate-level results are tabled in `tools/README.rst`.

## Known issues

Each line is a missed target, a failing test, a weakness or a check not made.
None is a known data corruption or hang.

- The 14 zero-blanking latency tests of `make test` are listed known failures (2.131 to 2.169 line times of 960 cycles in the large build's twelve `throughput_*_zero_blanking`, 2.580 and 2.521 of 288 cycles in `zero_blanking_latency` on the large and small builds), because the link's chunk order alone costs 1.875 or 1.5 line times and the line-end flush does not fit in the rest (`architecture.rst`, Budgets). Their marks waive the latency limit alone, and any other failure of these tests fails `make test` (`verification.rst`, Throughput).
- The link started by the frame's first chunk beat keeps a margin of only 1 cycle at slice 1 of a frame's first line in the zero-blanking `link_start_*` tests of `make test`, because slice 0's first line is 7 cycles late (large build) while every chunk's flush is fixed (`architecture.rst`, Budgets, Line-end flush).
- The synthesis estimates keep little margin: +20 ps on the large encoder and +0 ps on the small build's decoder (`make synth`, `make synth.hsr_dec.small`), and the estimate moved by tens of picoseconds between versions of the RTL whose changes lay elsewhere, so a later change may push a top over again, which `make synth` then fails (`tools/README.rst`, Repairs of the repaired release 1.2).
- The registered ports add about 18 cycles to a frame's first line and one cycle to every line of the latency of `make test`, because the frame-start beat waits in the input skid buffer while its bank is prepared (`interface.rst`, Port timing).
- `make mutants` waives M20 and M49, the most allowed, and proves M06 equivalent only on accepted configurations, because M20 only changes the macro shape chosen and M49's check is out of reach with no proof over the front and rate model written (`verification.rst`, Mutants).
- `crc_step` of `make formal` proves the 256-bit step on unit inputs and zero and relies on linearity for the rest, because the proof over all 2^288 inputs did not close (`verification.rst`, Chunk CRC).
- At the CRC's minimum width for RGB 12 at 8 bpp (296 large, 294 small) 57.6% (text) and 99% (gradient) of the groups are coarse in `crc_min_width_*` of `make test`, against 4.7% for RGB 8 at 288, so the picture is poor although every line starts free (`rate_control.rst`).
- `make pnr` and `make eq` run unit by unit, because each block is far past 40,000 cells. Four units end with hold slack at the fast corner below the flow's 20 ps margin though positive (lowest 18.9 ps, `hsr_dec_front`, `tools/README.rst`, Repairs of the repaired release 1.2).
- Four runs of `make formal` are bounded at 12 cycles (`ich.history`, `ich.lag`, `enc_ich.lag`, `enc_balance.order`), and the decoder's history is unbounded only at 8 entries of 6-bit pixels, because its full-size induction step did not finish in 6 minutes (`verification.rst`, Colour-history proofs).
- The rate model is proved by `make formal` only at widths below the minimum slice width, where a line has four groups, so no proof reaches a reset of the ramp (`verification.rst`, Rate model and buffer proofs).
- `cdc_fifo.order` of `make formal` checks the order of the crossing FIFO's entries only to 58 steps, which reach a pointer wrap, because the unbounded run left it undecided after 2,700 s (`verification.rst`, Clock-crossing proofs).
- A half of a clock-crossing wrapper still hands out entries for the few cycles before it sees the other side's reset, and entries it takes in that window are lost, and every reset must be held until the other clock has risen three times, both together at power-up (`architecture.rst`, Clocks and resets). The wrappers do not stretch a shorter reset themselves; their checkers flag one in simulation. `make formal` shows that two edges suffice for synchronizers that take exactly two, and the third edge, for a synchronizer that resolves an edge late, is argued and not proved (`verification.rst`, Clock-crossing proofs).
- The clock-crossing proofs of `make formal` are safety properties, so delivery of every value written is checked only by the unit bench `dv/unit/cdc` (`verification.rst`, Clock-crossing proofs).
- `dec_backpressure_abort` of `make test` meets a full input FIFO at a frame start on one image and seed per build, and the other backpressure tests need 50 falls of `s_axis_tready` a frame with 62 the lowest seen, so the margin rests on few cases (`verification.rst`, Decoder input backpressure).
- `make coverage` leaves some lines and branches unreached, among them the front's check for a word past the chunk's end (M49), and the clamp branches of the decoder's loop, back half and colour inverse read zero, because Verilator never counts a function branch that ends in `return` (`clamp_*` checks them, `verification.rst`, Coverage).
- The "reset alone" cover points rely on the tests' construction, because each cover module sees only its own block's reset, and BP offsets 3, 6 and 9 at the left edge reach the decoder only through `bp_left_edge_offsets`, because the encoder never chooses them (`verification.rst`, Cover points).
- After a chunk whose `tlast` or `tkeep` disagrees with `B(L)`, the damaged flag is stored one cycle after the beat enters the receive buffer, and no test checks that margin directly.
- `FRAME_COUNT` wrapping is untested because it needs 2^32 frames, and of the W1C writes that meet a new event only `STATUS` and `SLICE_ERR` meeting a CRC failure (`err_slice_err_meets_crc`) are tested (`verification.rst`, Chunk CRC).
- White noise and the 33-colour thrash image code at 14.4 to 21.9 dB in `make -C dv quality`, below the 30 dB minimum, because such content carries more than 3:1 allows, and the tables were tuned on the suite's own images.
- At 8 bpp, slices of 288 to 480 pixels code poorly in `make -C dv quality`, because each line must end several hundred bits below its start.
- A short input line holds `s_axis_tready` low for up to 959 cycles on the large build, while the encoder completes the line.
- The random tests have at most 4 lines (`make test`) or 64 (`make -C dv test-long`), and their drawn tables keep each `RC_OFS` within 8 of its default and `RC_TH` ascending, so wider configurations are not drawn.
- `make -C dv test-long CONFIGS=large` ran 31 of its 48 tests, because each 3,840-line test takes 50 to 55 minutes of one core: 27 passed (`full_frame` with latency 2.047 line times, of which 0.184 is the test's link offset, and the `throughput_*_product_full` points at most 1.857), the four `throughput_*_zero_blanking_full` that ran miss two line times (2.132 to 2.183) and are listed known failures like their short counterparts, and 17 `throughput_*_full` points were not run (`verification.rst`, Long suite).
- The link clock domain of release 2.0 is not in the tops, because its specification has open faults: at the lowest allowed `link_clk` the decoder's frame-start hold is never caught up (L9), and the encoder's crossing was sized for two mux words a `clk` cycle, which the line-end run now exceeds (`architecture.rst`, Link clock domain). The three crossing wrappers with their unit bench and proofs, and the testbench's two-clock mode with the tests of L1 to L5 (listed only for tops with `link_clk`), are in the tree.
- The large build's test models verilate the slice engines as hierarchical blocks only with an empty file of hierarchical parameters, because Verilator otherwise inlines them again without a message, and the coverage and mutant models stay flat (`verification.rst`, Models).
- The rate model computes group 0's drain as a full group when a line has a single group, which no legal configuration has (the fewest is 96 groups).
- Six of the seven mutant rows drawn on the repairs of release 1.2 (M79 to M85) are killed by `basic_rgb8`, the first test of their lists, so they show that the repaired lines are reached rather than that the new tests are needed (`verification.rst`, Mutants).
- The balance FIFOs now read two words a cycle from two RAM banks each, which doubles their macros (48 in the large build) and adds about 1,000 flops to each encoder engine (`make synth`).
- M93 of `make mutants` sets a half's request at its reset instead of clearing it, which under the wrappers' reset rule still works. Only the checkers' assertion that a half's request and answer are low in reset kills it, and that assertion was written after the row had passed the other checks (`verification.rst`, Mutants).
- Without ffmpeg, the three tests of `make test` that render ffmpeg's images end on the large build with a segmentation fault rather than the setup failure that the small build reports, because the bench goes on after a failed frame setup. They fail either way, and `.ci/run` installs ffmpeg.
- The quality suite, the soak, the long suites and `flip-seeds` were not run on this landing's RTL. The bitstream is unchanged, which every chunk of `make test` checks against the reference model.
