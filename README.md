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
| `doc/interface.rst` | ports, registers, errors, resets |
| `doc/verification.rst` | test plan and cover points |
| `doc/design_review.rst` | review findings and what covers them |
| `sw/hsr_regs.h` | register header for software |
| `tools/README.rst` | the tools, their versions and which runs each step |

## Running

The test command, which CI runs on a clean clone, is `bash .ci/run`. It
installs what it needs and then runs `make lint`, `make elab` and
`make test`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops and both builds, Verible format check |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests on fixed seeds, both builds (about ten minutes) |
| `make -C dv test-long` | full-size frames and long runs, not run by CI |
| `make -C dv quality` | PSNR report on the project's and ffmpeg's images |
| `make -C dv coverage` | Verilator line and branch coverage of the suite |
| `make formal` | SymbiYosys proofs |
| `make synth` | synthesis of both tops of the large build at 480 MHz |

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures.

| figure | large | small | target | measured by |
|---|---|---|---|---|
| input ready during active lines, product line timing | 1.0 | 1.0 | 1.0 | `make test` (`product_line`) |
| decoder output pixels per clock, product line timing | 8.0 | 2.0 | 8 / 2 | `make test` (`product_line`) |
| decoder line period with zero blanking (W = 192) | 195 cycles | 195 cycles | 192 | `make test` (`zero_blanking`, fails) |
| latency, encoder input to decoder output (largest) | 1.865 lines | 1.675 lines | under 2 | `make test` (`product_line`) |

The input-ready figure excludes the hold on each frame's first beat while its
configuration bank is loaded (18 cycles).

Quality, RGB-domain PSNR from ffmpeg's psnr filter on the nine images of the
quality suite (the project's text, UI, PQ text, gradient, noise and colour
thrash images, and ffmpeg's testsrc2, smptehdbars and mandelbrot), measured by
`make -C dv quality`:

| build | source | rate | median dB | min dB | target |
|---|---|---|---|---|---|
| large | 8-bit | 8 bpp | 47.66 | 14.43 | missed (minimum) |
| large | 10-bit | 10 bpp | 53.47 | 16.36 | missed (minimum) |
| small | 8-bit | 8 bpp | 47.90 | 14.58 | missed (minimum) |
| small | 10-bit | 10 bpp | 52.41 | 16.84 | missed (minimum) |

Images below 30 dB at the target points: white noise (14.4 to 16.8 dB), the
33-colour thrash image (16.5 to 17.8 dB) and mandelbrot at 8 bpp (24.7 dB
large, 27.6 dB small). The median target is met at both points. The quality
run was made before this landing's timing changes, which keep every output
bit, as `make test` shows.

Synthesis of the large build at the ASAP7 slow corner (RVT, 2,083 ps),
macros as black boxes of their Liberty timing, `make synth`. It was run on
this landing's RTL before the decoder's line-overlap change, which has not
been synthesized. The slack is synthesis's estimate of the layout. The named
paths are report slacks with ideal clocks, which rank paths but read worse
than the estimate.

| block | cells | registers | area µm² | macros | slack (estimate) |
|---|---|---|---|---|---|
| `hsr_enc` | 1,408,743 | 160,379 | 250,596 | 104 | -49 ps |
| `hsr_dec` | 411,025 | 70,646 | 112,711 | 56 | -25 ps |
| one encoder engine | 173,932 | | 30,993 | 13 | |
| one decoder engine | 49,070 | | 13,756 | 7 | |

| named path | report slack |
|---|---|
| encoder loop (`hsr_enc_loop`) | -252 ps |
| encoder decision stage | -9 ps |
| encoder lookahead (BP sums) | -179 ps |
| encoder report to fullness | -140 ps |
| rate model, fullness to QP (enc / dec) | +169 / +103 ps |
| decoder loop (`hsr_dec_loop`) | +138 ps |
| decoder prefix decode (`hsr_dec_ssdec`) | +317 ps |
| decoder stuffing / funnel | +203 / -106 ps |
| decoder colour history | -235 ps |
| balance FIFO macro inputs | +41 ps |
| rate buffer macro inputs / outputs | +1,225 / +1,614 ps |
| chunk packer inputs | +834 ps |

Formal proofs, `make formal`:

| run | unit and property | mode | depth | result |
|---|---|---|---|---|
| `rate_ctrl.coarse` | `0 <= F <= M`, line fits `B(L)`, exact drain | prove (pdr) | unbounded | pass |
| `rate_ctrl.free` | the same with free groups possible | bmc | 14 | pass |
| `enc_balance` | no overflow or underflow, bits in order | bmc | 12 | pass |
| `ich.history` | valid entries distinct | bmc | 12 | pass |
| `ich.order` | pending pixels applied in order | prove (k-induction) | 4 | pass |
| `fifo` | count, flags, order | bmc | 20 | pass |

Coverage of the RTL by the `test` suite on the small build, Verilator line
and branch points, `make -C dv coverage CONFIGS=small`: line 98.9% (994 of
1,005 points), branch 99.8% (1,222 of 1,224). The large build's coverage run
was not made (its coverage build is slow), and no exclusions are applied.

Mutants (deliberate test bugs applied to copies of rtl/), `python3
dv/mutants/run.py`. The table `dv/mutants/mutants.tsv` holds 26 drawn rows
with old text, new text and the test of each: 21 killed, 2 waived with their
reasons, 3 surviving (known issues).

## Known issues

Each line is a missed target, a failing test, a weakness or a feature not yet
built, with its reason.

- `zero_blanking` (a listed known failure in `make test`) fails on both
  builds: with no horizontal blanking the decoder starts a line every 195
  cycles against 192 at the source. The back end and raster output now start
  a line while the previous one drains, but the front still spends about
  three cycles at each line start (the receive buffer shows a new chunk's
  arrived bits only a cycle after the last one is released, and the first
  group can need six words where the first beat gives five). With the
  product's line timing (1389 cycles a line) the output keeps eight pixels
  per clock, but a source with zero blanking falls behind by three cycles a
  line until the link backs up.
- Timing at 480 MHz is not met yet. By synthesis's layout estimate
  (`make synth`) the encoder misses by 49 ps and the decoder by 25 ps.
  The open paths are the encoder loop (`hsr_enc_loop`, shift to
  reconstruction), the encoder's report of a group's bits into the rate model,
  the BP sum stage of the lookahead, the first threshold stage of the rate
  model, the decoder funnel's word-need compare and the colour history's
  update enables. This was the first attempt at each path.
- Quality: noise, the 33-colour thrash image and mandelbrot at 8 bpp fall
  below 30 dB (listed above). Noise and the thrash image carry more
  information than 3:1 allows. Mandelbrot at 8 bpp is a real miss of the
  rate tables.
- At the minimum slice width of 192 and 8 bpp every group of a line is forced
  coarse (`rate_control.rst`, headroom of the coarse rule), so quality at
  narrow slices and 8 bpp is poor. The stream stays exact and within budget.
- Errors and resets are partly built. The encoder flags short lines, long
  lines, early frame starts and extra lines but does not yet repair them as
  `interface.rst` specifies. The decoder does not yet restart its engines
  and raster output on an early frame start, so after an encoder reset in
  the middle of a frame it takes the next frame's chunks as the rest of the
  short frame (`reset_encoder_mid_traffic`, a listed known failure in
  `make test`). It does not check chunk padding. A refused frame releases its
  bank and `UPDATE_HOLD` works (`refused_then_three`, `update_hold`).
- Several checkers can fail at the very first clock edge when an internal
  reset starts low from random initial state (it then has no falling edge).
  The testbench excuses that single edge with a printed note and fails any
  later assertion.
- The decoder's `s_axis_tready` can drop for a cycle while a front reads the
  receive buffer, although the buffer has room.
- `make pnr`, the equivalence check of a routed netlist and the gate-level
  test of the synthesized netlist have not been run. `make synth` has.
- The long suite (`make -C dv test-long`), which holds the 3,840-line run at
  129/16 bpp, has not been run on the final RTL.
- Formal: four of the six runs are bounded (depths in the table). The rate
  model is proved only at small widths, below the minimum slice width, where
  the checks of the Bounds section still hold.
- The encoder's colour-history match is large, about 97,000 cells per engine.
- Coverage, formal and mutants: formal runs in CI. Coverage and the mutant
  runs were made by hand for this landing and are not in CI yet, because
  mutants survive (below). 26 of the 30 mutant rows are drawn; the decoder
  back end's four were not, because that unit was being changed when the
  table was drawn.
- Surviving mutants: M11 (a write to the rate buffer's free queue slot), M15
  (the decoder word queue's busy flag reset to 1) and M16 (the decoder front
  fetching words in one more state) survive the unit bench and the top-level
  selection. Each looks equivalent in function, but none is proved yet.
- `duplicates` shows the shape-selection functions of `hsr_ram_sp` and
  `hsr_ram_1r1w` written twice and the eight macro models sharing one body.
  Both are to be folded into shared code.
- The rate model computes group 0's drain as a full group when a line has a
  single group. No legal configuration has fewer than 64 groups.
