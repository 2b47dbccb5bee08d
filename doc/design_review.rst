Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported only faults they could show. A second reading of the plan and the
requirements later added cases R13 to R17. The chunk CRC was reviewed once
more, before its design work, against the released specification, and gave
C1 to C4. All four come from the field taking the last 32 bits of a budget
that the released checks still treated as padding. Every finding below held for the
plan. The table gives the failing case, its severity, the fix now in the
specification, and the test or run that covers it. A covering entry that
names a test that does not pass yet is listed in the known issues of the
README.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - 18 bpp on flat grey: once the fullness reaches zero, each group carries
       about 48 stuffing bits in substream 0, and 12-bit chroma at QP 0 needs
       three 13-bit suffixes plus a prefix. One 48-bit word per group feeds
       neither, so the decoder misparses and the balance FIFO grows.
     - serious
     - A funnel shifter requests words until its fill covers the longest
       element, up to two per group. Stuffing is split over the three
       substreams and both sides derive its length.
     - ``flat_18bpp`` and ``noise_12bit_qp0`` on both builds; fill assertion
       in the decoder front's checker.
   * - R2
     - The coarse check counted one unknown group. With the remaining budget
       exactly ``X + c (G - n) + f``, groups ``n - 1`` and ``n`` both cost
       ``X`` and the line ends past its budget.
     - serious
     - The check accounts for both groups in flight, with ``c`` for group
       ``n - 1`` when it was coarse, and starts from ``max(0, ...)`` because
       stuffing lifts the fullness to zero.
     - ``noise_8bpp`` on both builds; line-end assertion in the rate-control
       checker; model check of ``P + f <= B(L)`` on every line.
   * - R3
     - Two-colour text in ICH mode with all indices in substream 0 leaves Co
       and Cg empty for hundreds of groups, so a word requested early holds
       bits the encoder has not coded.
     - serious
     - Every mode puts at least one bit into every substream (one index per
       substream). ``SSM_DELAY = 120`` groups and the balance FIFOs are
       sized from it.
     - mux-word unit test; ``ich_ui`` and ``ich_thrash``.
   * - R4
     - Small build, 18 bpp, costly left half of slice 1: a decoder that starts
       on the first bits of its chunk outruns the link.
     - serious
     - A decoder engine starts a line once ``M - I + f`` bits of its chunk
       have arrived, or the whole chunk.
     - ``link_small_18bpp`` (small build) at the exact link rate.
   * - R5
     - An ICH entry within one step per coded component decodes to an RGB
       error of twice the step.
     - moderate
     - The error bound applies to the coded samples, where quantization
       happens. The testbench checks it there through the reversible
       transform and reports the RGB error as a figure.
     - sample-error check in every top-level test; RGB PSNR in the quality
       report.
   * - R6
     - 7,740 bits rounded up to 968 bytes add 4 bits a line, about two line
       times over a 3,840-line frame behind a link at the exact rate.
     - serious
     - Budgets are bit-exact, ``B(L)`` carries the fraction across lines, and
       the link model carries chunk bits only.
     - ``rate_129_narrow`` (240 lines at a narrow width, link at the exact
       rate); ``rate_129_3840`` on the small build in ``make test``, and on
       the large build with ``full_frame`` in ``make -C dv test-long``.
   * - R7
     - Two-line frames with the link held off: frame ``F + 2`` overwrites the
       bank that frame ``F``'s chunks still need.
     - serious
     - A bank stays busy until the last unit reading it finishes its frame. A
       frame start whose bank is busy is held.
     - ``short_frames_backpressure``, with the testbench's check that no
       frame start is taken while its bank holds frame ``f - 2``.
   * - R8
     - Raster start at ``W = 960``: slice 7's last word is read in the cycle
       its last pixel is written, but it is readable only later.
     - serious
     - The raster start threshold is derived with a word readable only in
       the cycle after its last pixel and the first read a cycle after the
       check, and keeps one pixel of slack on top.
     - Assertion in the raster output's checker; gapless output checked on
       eight slices in ``product_line``.
   * - R9
     - ``W = 8`` at 8 bpp gives a 64-bit budget, less than the initial words.
     - moderate
     - The minimum slice width is 288, where an all-coarse line fits with
       its flush and group 0 of a line can be free at 8 bpp in every format.
       Narrower slices are refused at frame start.
     - ``min_width`` and ``refused_width``.
   * - R10
     - BP at ``x = 0``: every offset saturates to the pixel being coded, which
       the ranking scores as zero distortion.
     - moderate
     - At ``x = 0`` BP predicts from the above pixel, or the midpoint on the
       row's first line, and the ranking uses the same rule.
     - Reference model self-test; ``bp_left_edge``.
   * - R11
     - A coarse cost equal to the 8 bpp drain makes every line coarse from
       group 0.
     - serious
     - A coarse group costs 18 bits against a drain of at least 24 at 8 bpp.
     - Mode counts printed by every test; quality report (``make -C dv
       quality``).
   * - R12
     - A straight rate-control chain after group ``n - 2``'s last residual
       is about 6 ns, and the ICH state after ``n - 2`` exists too late for a
       96-way match.
     - serious
     - Running size, region compares against precomputed offsets, per-region
       QPs formed ahead, cost estimates from the previous QP. ICH indices
       address the history after group ``n - 3``.
     - ``make synth.hsr_enc.large`` and ``make synth.hsr_dec.large`` at the
       slow corner. With the registered drain stage every stage of the rate
       model meets 2,083 ps in both blocks, from report to fullness to the
       limit stage (``README.md``). The estimate of both large blocks meets
       the clock, and the colour-history match is one unit over the group's
       three cycles (V1).
   * - R13
     - ICH indices at a line start: the encoder, with the next line waiting,
       addresses the history without the last two groups of the previous
       line, while an idle decoder has applied them.
     - serious
     - Groups are counted across line ends within a slice row. The history
       holds the updates of the last two groups in a queue that advances only
       with groups.
     - ``ich_line_start``.
   * - R14
     - Nothing bounded the fullness from above: the coarse check only guarded
       the line budget, so a run of worst-case groups could take ``F`` far
       above ``M`` and starve the decoder.
     - serious
     - A group is also coarse unless the bound on ``F(n)`` with both groups in
       flight is at most ``M``.
     - ``noise_18bpp_small`` (small build); ``F <= M`` assertion in the
       rate-control checker and the model.
   * - R15
     - A refused frame never released its bank, so the input hung two frames
       later.
     - serious
     - A refused frame releases its bank at once. A decoder restart releases
       the abandoned frame's bank once no unit reads it.
     - ``refused_then_three``; the decoder restart by
       ``err_short_frame_line``, ``err_short_frame_mid_chunk`` and
       ``dec_backpressure_abort``.
   * - R16
     - A frame start during a multi-register update loads half old and half
       new settings.
     - serious
     - ``CTRL.UPDATE_HOLD``: while set, a frame start reuses the previous
       frame's complete settings.
     - ``update_hold``.
   * - R17
     - With one slice the link is slower than the engine, so the raster
       output overtakes the engine.
     - moderate
     - ``START_EXTRA`` raises the decoder's start threshold by the bits the
       link falls behind over the line.
     - ``one_slice_line_timing``.

   * - C1
     - Large build, RGB 12, 8 bpp, ``W = 288``, ``CRC_EN = 1``: group 0 is
       free only if ``X + c (G - 1) + f = 2,281`` fits the coded budget, which
       is 2,304 in release 1.0 but 2,272 with the field. Every later group
       meets the same inequality, so every line is coarse (13 to 18 dB) and
       nothing is flagged. The small build fails the same way at 288 to 292.
     - serious
     - The field counts as flush, ``f' = f + 32``, in the ramp, the coarse
       rule and the width check ``X + c (G - 1) + f' <= Bmin``. The minimum
       width is given per build and format with ``CRC_EN = 1`` and stays 288
       with ``CRC_EN = 0``. The reset values stay an accepted configuration.
     - ``crc_min_width_8b`` and ``crc_min_width_12b`` (coarse share printed,
       group 0 free on every line), ``crc_min_width_refused``, on both builds;
       the model's minimum width checks.
   * - C2
     - RGB 8, ``W = 304``, 8 bpp, ``I = f + 18``: with the field the line-end
       bound needs ``F(G-1) <= -14``, so the mux words can end 26 bits before
       ``B(L)`` and the packer overwrites their last six bits with the CRC.
       The decoder sees a padding error on a clean stream.
     - moderate
     - The initial offset check uses ``f'``: ``I >= f' + c`` with
       ``CRC_EN = 1``.
     - ``crc_initial_offset`` (smallest ``I`` on noise exact, one less
       refused) on both builds; the model's check that the padding up to the
       field is never negative on every line.
   * - C3
     - The plan defined the CRC over bits 0 to ``B(L) - 33``, but a packer
       running fixed 256-bit steps over whole beats computes that message
       followed by 32 to 287 zero bits, a different value in every chunk.
     - moderate
     - The CRC is defined over the chunk's whole beats with every bit from
       ``B(L) - 32`` on taken as zero, which the packer, the demux and the
       model all compute.
     - ``crc_field_positions`` (``B(L) mod 256`` of 0, 1, 31, 32 and 255)
       and ``crc_backpressure_last_beat``, chunks compared with the model;
       the model's bit-serial CRC check. The proof of the 256-bit step against
       serial steps is not part of these tests.
   * - C4
     - The release padding check records the chunk's last one bit over all
       beats. With the CRC in the last 32 bits, every clean chunk shows a one
       bit past the coded data, so every slice is flagged and filled.
     - moderate
     - With ``CRC_EN = 1`` the receive buffer masks the bits from
       ``B(L) - 32`` on before it records the last one bit, and the padding
       and past-the-end checks use ``B(L) - 32`` as the chunk's end.
     - Every clean test with ``CRC_EN = 1`` on both builds (no
       ``SLICE_ERR``); ``crc_padding_below_field`` and ``crc_field_flip``.

Rejected fix: basing ``QP(n)`` on the fullness after group ``n - 3`` would ease
R12, but the requirements fix the lag at ``n - 2``.

Review of release 1.1
---------------------

Release 1.1 was reviewed once more against its own RTL and results, and gave
V1 to V4. The landing that answered them was reviewed in turn and gave V5 and
V6.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - The encoder's colour-history match is three units of 32 entries, one
       per pixel of the group, 65,299 cells per engine and about two fifths
       of the encoder, because the history after group ``n - 3`` was complete
       only in the start cycle of group ``n``.
     - moderate
     - The encoder has a history of its own, ``hsr_enc_ich``, which keeps the
       state after group ``n - 3`` for the three cycles before the decision
       of group ``n`` as a copy, and one unit matches the group's pixels one
       per cycle. The indices and the decoder do not change.
     - Every test of ``make test`` bit-exact on both builds; the proofs
       ``enc_ich.history``, ``enc_ich.history_small``, ``enc_ich.order`` and
       ``enc_ich.lag``; ``make synth.hsr_enc.large`` (45,319 cells);
       ``make pnr.hsr_enc_core`` and ``make eq.hsr_enc_core``.
   * - V2
     - The mux-word model steps a group only with 120 groups queued behind
       it, so every line ends with a run of up to 120 groups at one a cycle
       before its chunk is complete.
     - moderate
     - Tried and not kept: a model that steps as soon as its words are whole
       stays bit-exact, but its flush then follows the content, and a chunk
       whose flush is longer than the frame's first misses its slot on a link
       started by that chunk (four small-build zero-blanking throughput tests
       underflowed). The fixed lag stays. The occupancy proof now derives the
       balance FIFO's capacity from the model's rules.
     - ``flush_*`` on both builds measure the flush;
       ``enc_balance.occupancy``; the latency figures in the README.
   * - V3
     - The README's synthesis table listed report slacks before repair as
       timing misses, although the estimate of the full blocks and every
       layout met the clock.
     - minor
     - Timing is signed off by the estimate of ``make synth`` and the
       post-route slacks of ``make pnr`` at both corners. The named paths are
       kept as information.
     - ``make synth`` on both large tops; ``make pnr`` of every changed unit.
   * - V4
     - ``bash .ci/run`` took 2,523 s on a clean clone against the half hour.
     - minor
     - The large build's test models verilate the slice engines as
       hierarchical blocks. The long tests have a time-out of their own.
     - The CI run of this landing (README).
   * - V5
     - The ``flush_*`` tests checked a bound that the testbench summed from
       the stages the architecture notes listed, with one cycle for every
       unit of unstated depth. All twelve missed it by 13 to 31 cycles, so
       they were known failures against a bound that no designer stated.
     - minor
     - The architecture notes (Budgets, Line-end flush) state the path stage
       by stage on both builds, from two traces that agree to a cycle, with
       the worst cases of the mux-word model's line-end run and the first
       line's backlog. Each chunk is checked against the fixed stages plus
       the run's extra cycles computed from the model's word requests. No
       stage was shortened: the rate buffer's descriptor wait (2 cycles)
       and the packer's start (1 cycle) could be, and release 2.0 replaces
       both units.
     - ``flush_*`` on both builds, every chunk 16 to 18 cycles under its
       bound; a bound set 17 cycles lower fails ``flush_noise_8``.
   * - V6
     - The README had grown to 527 lines of run history, against a short
       README with a diagram, features and measured results.
     - minor
     - The README holds one table of results with the make target of each
       figure and one line per known issue. History moved to the document
       that explains it.
     - Reading the README against the results of this landing.

Review of release 1.2
---------------------

Release 1.2 was reviewed against its RTL, its layouts and its documents, with
the cases below worked through the bench. V7 and V8 lose data. V9 to V14 are
smaller, and V15 was found in the test flow. The repaired release was reviewed
once more and gave V16 to V18.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - V7
     - A short frame right behind a complete frame that is still leaving the
       raster output (``m_axis_tready`` high one cycle in twenty): the abort
       emptied every receive buffer, output buffer and raster line, so the
       complete frame lost its remaining lines and its ``FRAME_DONE``.
     - serious
     - The abort carries the abandoned frame's bank parity. Each unit drops
       only the items of that frame, which are always the newest in its
       queues, and the raster output fills a line only if that frame has
       reached it (Architecture, Frame abort).
     - ``err_short_frame_behind_output`` on both builds; the unit bench
       ``dv/unit/dec_abort``; the receive buffer's proofs; assertions in the
       checkers of the receive buffer, front, back, output buffer and raster
       output.
   * - V8
     - 12-bit RGB at 18 bpp with noise tails, and 8-bit RGB at 18 bpp with no
       blanking, link started at the edge where the frame's first chunk beat
       moves: the line-end run took two or three cycles for each group of more
       than two words, so a later chunk came up to 52 cycles after its slot
       and the link ran up to 5,175 bits short.
     - serious
     - The mux-word model steps the line's last groups at one a cycle with
       all of their words, the balance FIFOs read two words a cycle, the rate
       buffer takes six words a cycle, and every chunk is released to the
       packer ``N + 3`` cycles after its line's last group enters the model,
       so the flush no longer depends on the content (Architecture, Budgets,
       Line-end flush).
     - ``link_start_*`` and ``flush_*`` on both builds; the latency of the
       ``throughput_*`` tests; assertions that each chunk is complete at its
       release; ``enc_balance.*`` and ``enc_ratebuf`` proofs.
   * - V9
     - Back-to-back frames with the second at the least accepted ``M - I``,
       and a link slower than ``START_BITS`` assumes: the decoder front's
       checker ``group_rate_a`` fired on legal input, once for a first commit
       that waited a cycle for a beat the prefetch had not loaded and once
       for a wait lost in a record-push cycle.
     - minor
     - The checker counts that first-commit wait as a wait on the link and
       carries a push cycle's wait over to the next record. Architecture,
       Decoder front, states when a line boundary costs a cycle.
     - ``dec_front_back_to_back`` on both builds and ``dec_front_slow_link``
       on the large build.
   * - V10
     - ``CTRL = 0`` while the frame-start beat is held for its bank: the
       demux saw the held beat's valid fall, which its checker ``in_hold_a``
       refuses.
     - minor
     - The demux takes the skid's valid as it is and gates acceptance with
       the stream's enable inside, as the encoder's splitter does.
     - ``err_enable_clear_start_held`` on both builds.
   * - V11
     - A chunk with two beats whose ``tkeep`` disagrees, and W1C writes of
       ``SLICE_ERR`` and ``STATUS`` between them: the second beat set the
       bits and ``irq`` again.
     - minor
     - The demux reports a chunk's framing error once, at its first
       disagreeing beat. The damaged marking is unchanged.
     - ``err_damaged_chunk_once`` on both builds; ``slice_err_once_a`` in
       the demux's checker.
   * - V12
     - A W1C write of ``SLICE_ERR`` whose access cycle ends at the edge at
       which a CRC failure sets the bit: the register checker's
       ``a_write_clears`` fired, although the event rightly wins.
     - minor
     - The checker leaves out both events that set the bit.
     - ``err_slice_err_meets_crc`` on both builds.
   * - V13
     - A reset of one side of ``hsr_cdc_fifo`` or ``hsr_cdc_handshake``
       cleared the other side's half asynchronously, so that side's outputs
       could change between its own clock edges.
     - serious
     - Each half is reset by its own reset alone. It learns of the peer's
       reset as a synchronized level, goes idle at its own edge and clears
       what the peer reads only once the peer is idle, and both halves
       restart after a handshake. The pointers and toggles that the other
       clock samples have no reset and are cleared only while the other half
       is idle.
     - The unit bench ``dv/unit/cdc`` checks that no output of a half
       changes between its own clock edges; it failed on every seed before
       the change. ``cdc_fifo.*`` and ``cdc_handshake.*`` proofs with a
       reset of either side alone, ``cdc_fifo.order`` bounded.
   * - V14
     - The layout's port budgets gave every unit 30% of the period on each
       side of a port, although 33 boundaries are crossed by logic on both
       sides, and the minimum output delay of 10 ps asked for no hold margin.
     - moderate
     - Each crossing has a row in the layout constraints whose two shares add
       up to one period, and every minimum output delay is the hold time of
       the library's flops, -23 ps. The layout summary fails on a crossing
       whose shares exceed a period or an output through logic without a
       row.
     - ``make pnr`` and ``make pnr-summary`` of every unit; ``make
       pnr-crossings`` on the unit netlists.
   * - V15
     - A known-failure mark hid every failure of its test, so a chunk
       mismatch or a link underflow in one of the 14 marked zero-blanking
       tests would have passed ``make test``.
     - moderate
     - A mark names the one check it waives, the latency limit, and any
       other failure of the test fails ``make test``.
     - A marked test with a forced chunk mismatch fails ``make test``
       (Verification, Throughput).
   * - V16
     - The repairs of V7 to V15 added about 47,000 cells to the large
       encoder, and the estimate of its synthesis missed 480 MHz by 6 ps, the
       latest path running from the matched pixel to the colour-history
       distortions, while ``make synth`` still passed.
     - moderate
     - The matched pixel is held in two equal registers, each driving half of
       the 32 entries. The loop's load select, the rate model's region flags
       and configuration sums, the balance FIFO's RAM count and the
       decision's shift of QP(n-1) start from flops. ``make synth`` fails
       when the estimate misses the clock.
     - ``make synth.hsr_enc.large``, which fails on the RTL before the change.
   * - V17
     - ``hsr_cdc_fifo`` and ``hsr_cdc_handshake`` started from unknown
       state: the agreement's request and answer had no reset and changed
       only out of reset, so both halves stayed in reset and took no value.
     - serious
     - A reset drops its half's request and answer, and a half in reset
       clears its pointers or toggles once it sees the other half's pending
       level. Each reset is held until the other clock has risen three times,
       so that no answer from before a reset is taken for the next request.
     - ``make -C dv/unit/cdc xstart`` and ``make gate-cdc``, four-state
       starts of both wrappers, which fail on the RTL before the change; the
       checkers flag a shorter reset.
   * - V18
     - An early frame start inside the frame's last line: the encoder ends
       the frame as a complete one and sets ``FRAME_DONE`` at the next edge
       after its last chunk beat, at least one edge earlier than the
       specification gave.
     - minor
     - Interface, Stream errors states the case.
     - Documents only.

Link clock domain
-----------------

The link clock domain of release 2.0 was reviewed once, before any design
work, against the released specification, and gave L1 to L5. Writing its
specification then found L6 to L8, each by working a case through the plan,
and the first two-clock runs of its RTL found L9. The testbench holds the
tests of L1 to L5, listed only for tops with ``link_clk``. The tops of this
release do not have the domain, so these tests do not run here, and the README
lists the feature as not yet built.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - Small build, two slices, 18 bpp, ``link_clk`` at the beat rate
       (56 MHz): each engine moves 480 mux words a line, but a crossing of one
       entry of at most two words per link cycle carries at most 364. The
       engine stalls, input ready falls and the link underflows.
     - serious
     - Mux words are gathered into 256-bit beats on ``clk`` and cross a beat
       per entry. ``link_clk`` is at least half of ``clk``, so a beat per
       link cycle exceeds an engine's peak production.
     - Both builds at the slowest allowed link clock, 18 bpp, noise and flat:
       input ready 1.0 through active lines, no link underflow.
   * - L2
     - One slice, 8 bpp, ``link_clk`` at the beat rate: chunks leave back to
       back, so a one-port rate buffer is read in every link cycle and the
       next line's writes never get the port. A receive buffer written in
       every cycle of its chunk fails the same way.
     - serious
     - Both buffers have two single-port banks by beat parity, with one write
       and one read in every link cycle.
     - One and eight slices at the slowest allowed link clock with chunks
       back to back: no gap on the link, no engine stall.
   * - L3
     - The decoder's head start stays in link-side RAM. At 83 MHz forwarding
       brings 44 bits per core cycle while the front takes 52 on noise, so by
       group 15 the front waits and ``UNDERRUN`` is set.
     - serious
     - ``link_clk`` is at least half of ``clk``, so forwarding (128 bits per
       core cycle or more) exceeds the front's peak demand (72). The start
       rule's bound includes the forwarding and the crossing delay.
     - 12-bit RGB noise at 18 bpp at the slowest allowed link clock on both
       builds: a started front never waits, gapless output.
   * - L4
     - Encoder core reset alone while a crossing holds two entries: the write
       pointer returns to 0, the link half still at read pointer 9 sees seven
       entries and sends five stale ones, possibly a stale frame start. A
       decoder link reset alone leaves the front parsing stale beats.
     - serious
     - Either reset resets both halves of every crossing, each half is
       released by its own synchronizer, and neither side uses a crossing
       until it sees its peer out of reset. A peer reset ends the frame
       (encoder) or aborts it (decoder).
     - Each domain's reset alone in mid-traffic on both blocks, then a clean
       frame; the proof ``cdc_fifo.prove`` with a reset of either side.
   * - L5
     - Two slices, eight-line frame: the packer, given only per-chunk fields,
       cannot tell a late chunk of slice 2 from one that does not exist, nor
       see the frame's end, so it hangs or never releases the bank. The
       decoder's link side lacks the start need, and one copy of the fields
       held until the bank's release blocks frame F+1 for up to a line.
     - serious
     - Each chunk's record carries the last slice of the line and the last
       line of the frame. The decoder's grant returns the start need, and the
       link side keeps its fields per bank parity.
     - Frames of one to eight slices and two to eight lines back to back with
       a configuration change on every frame, both builds, two clock ratios.
   * - L6
     - Large build, zero blanking, ``W = 960``, 8 bpp, flat image: a chunk is
       30 beats, about 22 of them padding. With one in-order lane per engine
       the front pops 8 padding beats at every line end and waits for 14 more
       to be forwarded, while it has no spare cycle, so ``UNDERRUN`` is set
       and the line period grows.
     - serious
     - Two lanes per engine, used by chunks in turn. A chunk's close record
       goes on the other lane ahead of the next chunk's first beat, and the
       beats behind the one holding the last one bit are dropped on the link
       side and read as zeros.
     - Flat content at 8 bpp with zero blanking at the slowest allowed link
       clock: gapless output, no ``UNDERRUN``.
   * - L7
     - A chunk arrives whole with a CRC mismatch and waits in the link side
       while its engine finishes the previous line, then an early frame start
       aborts the frame. Its close record never crosses, so ``CRC_ERR`` is
       never set.
     - moderate
     - All link status crosses on one events handshake, merged while a
       transfer is open. Only the damaged flag, which the front needs, stays
       in the close record.
     - A CRC flip in a chunk held behind the previous line, followed by an
       early frame start: ``CRC_ERR`` set for its slice.
   * - L8
     - The lanes already hold the next line's beats when an early frame start
       arrives. The fronts decode that line before they reach the abort
       record, and the raster output sends pixels of an aborted frame.
     - moderate
     - ``SHORT_FRAME`` on the events handshake starts the abort on ``clk`` at
       once. The abort record still marks where the old frame ends in each
       lane, and no FIFO is flushed from one side.
     - An early frame start with full lanes: no pixel of the aborted frame
       after the line in progress.
   * - L9
     - Large build, 18 bpp, ``link_clk`` at the beat rate of the frame (the
       lowest the specification allows), frames back to back: the decoder
       holds its frame-start beat for the bank request and grant, about 7
       ``link_clk`` and 22 ``clk`` cycles (20 link cycles at 0.567 of
       ``clk``), while the link delivers a beat in every link cycle. The
       5,000 bits that arrive meanwhile are never caught up, because the
       decoder takes at most one beat a link cycle, and every frame start
       adds as much again.
     - serious
     - Open. The range of ``link_clk`` needs a margin over the beat rate that
       clears the hold within a frame, or the link needs idle time between
       frames, and the specification must state the hold in link and ``clk``
       cycles so that the link's own buffer can be sized from it.
     - ``flat_18bpp``, ``link_slowest_*`` and ``link_frames_changing_*`` on
       the large build, run with the release 2.0 RTL in development, which
       fail with the decoder more than 4,096 bits behind the link.
