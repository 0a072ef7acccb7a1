..
   ============================================================================
   design_review.rst : faults found in the architecture and their fixes
   ============================================================================

######################################
Pawcatuck-BDM Design Review
######################################

1 Result
========

Before design work, the architecture was checked by working concrete cases
through it step by step: requests meeting on the same state, full queues, and
errors and resets in mid-operation. Its cycle budgets were recomputed and found
sound. Every fault that could be shown with a failing case was fixed in the
architecture, and each one names the test or run that covers it, as defined in
the Pawcatuck-BDM Verification Plan. Rows 13 to 17 come from a second reading
of the architecture, and rows 18 to 34 from cases found after the RTL was
written.

A fault is rated high when it corrupts data, loses or duplicates a report, or
locks the instance, medium when it gives a wrong result in a reachable
configuration or misses a requirement target, and low when it needs a narrow
case.

The faults are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 34 16

   * - No.
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - pbd_estim receives a slot about 360 symbols into a 1,000-symbol burst
       and reads the postamble at once. The sample buffer still holds the
       samples written 16,384 counters earlier, with valid check bits, so
       estimation and the second pass run on stale samples.
     - high
     - pbd_ingest serves a read chunk only once the write counter has passed
       its last raw sample, filter tail included, for every requester. The
       round robin skips a requester that is not ready. An assertion checks
       that no read returns a counter at or beyond the write counter.
     - top_b2b_long, ingest_random
   * - 2
     - A slot is dropped for overflow while its samples are in the RAM, ECC
       and filter pipelines. pbd_estim moves on to the next slot and takes
       about 8 samples of the dropped one as its preamble, and every later
       request on that port stays shifted. A flush does the same.
     - high
     - Every read carries a tag of epoch, slot, pass and request. A cancel
       ends the request with an in-band end marker, requesters discard beats
       with a foreign tag, and drops travel in-band on the context and the
       last beat.
     - top_overflow, top_overflow_early, top_overflow_mid, top_flush,
       top_flush_random, top_wdog, ingest_random
   * - 3
     - With the report ring full, the decoder queue holds a flushed slot on
       LLR buffer A. The flush returns A to rate recovery, which refills it
       for a new slot, and the decoder later pops the flushed entry and
       releases A again, so two units use A.
     - high
     - Each buffer has one release point. A flush returns both buffers and
       clears the buffer reference of every context in the same cycle. Idle
       after a flush means no stage processing and both buffers with rate
       recovery.
     - top_flush, top_flush_random, top_wdog, rrec_flush, ldpc_flush, and
       the ownership assertions of pbd_llr_store, and the llr_store proof
       of ``make formal``.
   * - 4
     - The instance is reset while pbd_out has sent 6 of 16 write beats and
       pbd_plan has half a read burst. The memory still owes read beats and
       responses, so the next descriptors are spliced and the next payload
       lands in the old burst.
     - high
     - No guard is added, because AXI requires manager and subordinate to be
       reset together and a guard would add a second reset domain. The
       specification states that the AXI peers are reset with the instance,
       that a flush restarts one instance, and what a reset loses.
     - top_reset
   * - 5
     - The register bank was copied when pbd_plan prefetched a flagged
       descriptor up to 16 slots early, so a set written across that moment
       was torn, and a rejected flagged descriptor lost the commit or caused
       a false one.
     - medium
     - Descriptors carry a superframe number under parity. Software commits a
       shadow set for a named superframe, the copy happens at the first
       parity-good descriptor with a new number, and shadow writes are
       refused while a set is pending.
     - top_commit, top_mixed, top_rolloff, ctrl_unit
   * - 6
     - A parity-good descriptor whose slot lies before the previous accepted
       one was accepted, so reports left slot order and the slot escaped the
       protect pointer.
     - medium
     - An entry is accepted only if it starts at or after the end of the
       previous accepted entry, compared modulo 2^48. An assertion at the
       slot queue checks that accepted starts increase.
     - top_reject, plan_unit
   * - 7
     - QPSK with A = 72 and 736 data symbols gives E of twice the non-filler
       count, so two cursors update one LLR row in consecutive cycles and the
       second read misses the first write. Every repeated bit keeps one copy.
     - medium
     - pbd_rrec forwards the pending sum to a read-modify-write of a row
       whose update is still in flight.
     - rrec_offsets, rrec_offsets_gaps
   * - 8
     - Lag-one differential correlation at the 10% point of QPSK rate 1/5
       (about -3 dB) with P = 128 misses about 30% of bursts at the threshold
       that keeps false alarms under 2 in 2,000 slots, and one threshold
       cannot serve every preamble length.
     - high
     - Coherent 8-symbol segments with differential products of consecutive
       segments, at about 0.4 dB of segment loss at 2% offset. One threshold
       register per preamble length.
     - detect_unit, target_detect (reduced, in ``make test``) and
       target_detect_full, with burst starts over the whole window.
   * - 9
     - At 0 dB, 1,000-symbol bursts with P = 32 were missed most of the time,
       so no Es/N0 was reported and the reported values were biased.
     - medium
     - Bursts of 1,000 symbols or more that must report Es/N0 down to 0 dB use
       P of 64 or more, where the segment detector misses about 0.3%.
     - track_esn0 and track_esn0_pilots at P = 64 and 128, and target_esn0
       at the top level, with the P = 32 figure listed beside it.
   * - 10
     - The preamble-to-postamble phase difference is ambiguous, and the
       preamble estimate picks the wrong branch on 5% to 64% of long bursts.
       With pilots off the loop then slips and the reported Es/N0 drops by
       several dB.
     - medium
     - Frequency comes from the whole preamble and is refined by the
       postamble only when its error bound keeps the branch unambiguous, by
       chained pilot phases when pilots are on, and otherwise by the loop,
       whose pull-in covers the residual. Signal power for Es/N0 is estimated
       block by block.
     - estim_unit, top_corner_offset (2% offset, pilots off, on
       1,000-symbol bursts with P = 64 and 128, 300-symbol bursts with
       P = 32 and a 4,096-symbol 16APSK burst), and top_phase (2% offset of
       either sign, pilots off, P = 32, 15 dB, 16 bursts of 1,000 and 12 of
       4,096 symbols over all four constellations, payload and Es/N0), and
       track_pullin, which measures the pull-in range of the loop at P = 32
       and fails for 16APSK at 15 dB (Pawcatuck-BDM Known Issues, section 1)
   * - 11
     - With pilots on, data regions whose length modulo 64 was 0 or 61 to 63
       had no pilot layout.
     - low
     - Pilot positions follow from the position in the data region (j mod 64
       of 60 or more).
     - track_pilots, every data-region length remainder
   * - 12
     - A good payload held in the staging buffer, which has no ECC, behind a
       full ring takes an upset and is still written as good.
     - low
     - pbd_out checks CRC24A again on the words it writes.
     - out_unit, a staging bit flipped by the testbench
   * - 13
     - A register set committed for a superframe that has no slots stayed
       pending for ever and locked the shadow registers.
     - high
     - The pending set applies when the new superframe number equals or has
       passed the pending one, modulo 2^16.
     - top_commit, ctrl_unit
   * - 14
     - A muted carrier (every sample zero) produced an all-zero payload that
       was marked good.
     - high
     - A zero metric or zero window energy is not detected, and a slot whose
       channel LLRs are all zero is never good.
     - top_muted, detect_unit, rrec_mix
   * - 15
     - A flush discarded a future slot that detection had already taken.
     - medium
     - A slot stays in the plan queue until its search window begins, so a
       flush never discards a slot whose window has not begun.
     - top_flush, plan_unit
   * - 16
     - Interleaved read chunks of the two requesters mixed the samples of two
       slots in the matched-filter delay line.
     - high
     - pbd_mf keeps one delay line per requester.
     - mf_random
   * - 17
     - A carrier idle for more than 2^47 samples rejected every new entry as
       overlapping.
     - medium
     - The stored end of the previous accepted entry is forgotten once the
       write counter is more than 16,384 samples past it.
     - top_idle_overlap, plan_unit
   * - 18
     - A forward jump of the sample counter skips the counters of a whole
       burst. Its slot reads the words of those counters, which still hold
       the samples written one buffer length earlier, and no gap flag lies in
       its span, so another burst is decoded under its descriptor.
     - high
     - pbd_ingest keeps the last four jumps as ranges of skipped counters and
       marks every read that meets one as a gap. A fifth jump turns the
       oldest range into a floor below which every read is marked.
     - top_skip, ingest_random
   * - 19
     - A random flush finds pbd_estim draining a burst whose stream already
       ends in its last symbol. pbd_estim still sends an end beat, so the
       slot has two ends, and the second ends the next slot in pbd_track as
       soon as it starts. Streams and contexts stay out of step until the
       instance stalls.
     - high
     - pbd_estim sends an end beat only for a stream that a cancel, a gap or
       an abort cut short. An abort in the cycle that hands the context to
       pbd_track cancels the burst read, so that context still gets a stream
       that ends.
     - top_regress_2, top_flush_random
   * - 20
     - The synthesized instance is held in reset with its AXI4 peers. The
       payload writer drives ``m_axi_bready_o`` high throughout, so an output
       of the instance is high while ``rst_ni`` is low, which section 9.6 of
       the interface specification forbids.
     - low
     - The B ready of the payload writer comes from a register that reset
       clears and that is set one cycle after the release.
     - make gate-top (reset test), out_unit
   * - 21
     - A flush arrives while the peak search of pbd_detect has its shared
       iterative CORDIC running. The CORDIC has no clear and finishes the
       abandoned vectoring, so a new search that reached the CORDIC before it
       finished could start it while busy and take the old result.
     - medium
     - The search starts the CORDIC only while it is idle, and a done that
       belongs to an abandoned search is ignored and checked by an assertion.
     - top_flush_random, detect_unit
   * - 22
     - Two RAMs of one unit find errors in the same cycle (a scrub read of the
       same word in both LLR buffers). The unit merges its RAMs into one
       event, so the ECC counter moves by one where two reads found errors.
     - medium
     - Every SECDED RAM sends its own event to pbd_ctrl, which adds the
       events of one cycle in a registered sum ahead of the 32-bit counters.
     - ctrl_unit, top_ecc_multi
   * - 23
     - A double-bit error in one LLR row mid-decode at high Es/N0. The
       decoder reads the word as zero once, but goes on subtracting the old
       check messages of those bits, so after convergence eight bits hold
       strong values of the wrong sign and the slot decodes BAD after every
       iteration.
     - medium
     - The lanes of an uncorrectable word take the layer's previous message,
       and their old messages are not subtracted until that layer comes
       round again, so the values are rebuilt from check messages alone.
     - ldpc_sweep, top_ecc
   * - 24
     - pbd_estim holds a context that waits at its output without a stream,
       or the tail of a stream after its sequencer went idle. Its busy flag
       leaves both out, so ``STATUS.idle`` reads 1 while a slot is held.
     - low
     - The busy flag covers every state but idle and any symbol still
       offered at the output.
     - estim_unit, top_idle_poll
   * - 25
     - 16APSK, N = 323, P = 32, pilots off, 16 dB. The postamble may refine
       the frequency only from about 22 dB, the preamble-only error of
       1.4 standard deviations is inside the bound, and the
       decision-directed loop at the register gains does not pull it in, so
       the slot decodes BAD.
     - medium
     - The refinement rule takes the preamble's own Es/N0, capped at 20 dB,
       against 48 D^2/P^3, in the RTL and the floating-point receiver alike.
       Bursts without pilots start the loop at wide acquisition gains that
       narrow every 256 symbols down to the register gains.
     - top_cover, top_pilots_off
   * - 26
     - Back-to-back 192-symbol bursts with P = 128 at 8 Msym/s. The preamble
       estimate of pbd_estim takes up to 1,903 cycles on the shared CORDIC,
       more than the slot time allows, so the instance falls behind and the
       sample buffer overflows.
     - medium
     - The 64 segment rotations go one per cycle through the pipelined
       CORDIC of the segment unit, which is idle while the solver runs. The
       worst estimate takes 936 cycles after the preamble read. The reads of
       one slot in turn still took about 3,200 cycles, so the burst read of a
       slot now runs under the estimate of the next, and pbd_detect queues
       its samples so that it never holds the filter output for pbd_estim.
     - estim_unit, top_b2b_p128
   * - 27
     - Back-to-back pilots-on bursts whose data region has no pilot block.
       Every data symbol waits for the unique-word anchor at the burst end,
       so pbd_track needs 4.04 to 4.11 cycles per symbol on those streams.
     - low
     - pbd_track takes the next context while the loop and output finish
       the slot before, keeping the old slot's few settings in registers.
     - track_pilots, track_overlap
   * - 28
     - The first payload write of a QPSK slot is held after two beats while
       two empty slots finish as NOT_DETECTED behind it. pbd_ldpc passes
       such a context on in its pass state without counting as busy, so
       ``STATUS.idle`` reads 1 while slots are held. The flush sequencer
       used the same signal, and a flush must be able to end while pbd_out
       is held.
     - low
     - pbd_top derives ``flush_idle`` for the sequencer and
       ``instance_idle`` for ``STATUS.idle``. The second also waits for a
       context offered by pbd_detect and for the new ``idle_o`` of
       pbd_ldpc, which covers the pass state and the packer.
     - top_idle_poll, top_wdog_decode, ctrl_unit
   * - 29
     - Ten short slots in flight behind a report ring that software holds
       full. pbd_ldpc and the four entries of the decoder queue fill up,
       pbd_rrec waits to push, and pbd_estim, pbd_track and pbd_demap each
       hold a flushed context, so a flush stays open until the ring is freed.
     - high
     - A stage that holds only flushed or finished items for the next stage
       raises ``flush_wait_o``, and the flush end of pbd_top does not wait
       for it. ``STATUS.idle`` still waits for every stage.
     - top_flush_held, demap_flush_held, track_flush_held, track_held_bp,
       estim_flush_held, and ``a_flush_held_bound`` in every top-level test
   * - 30
     - The smallest code of base graph 2 (A = 6, K' = 30, Zc = 5) in a QPSK
       burst of N = 64 and P = 32 has E = 32. It passed the check K' <= E_0
       but cannot be decoded even from noiseless LLRs.
     - medium
     - The acceptance checks refuse a code whose K' + 2 Zc exceeds E_0, so
       block 0 carries the four core parity columns. The highest rate
       accepted is 11/12.
     - plan_unit, top_rate_cap, top_rate_cap_decode, and ``make rate-sweep``
       outside CI
   * - 31
     - The cubic Lagrange interpolator and the truncated 33-tap filter at
       roll-off 0.05 set an Es/N0 floor of 23 dB, which lowers the report by
       0.6 to 1.2 dB at 15 dB, the edge of the accuracy target.
     - medium
     - The interpolator uses a cubic Farrow basis optimized over the signal
       band, and coefficient sets 0 and 1 hold the 33-tap filters with the
       least intersymbol interference after the transmit filter. At carrier
       offsets up to 2% the RTL floor is 26.15 dB or more at set 0 and
       30.68 dB or more at the other sets.
     - ``make run-esn0_edge``, estim_interp, target_esn0_r005,
       target_loss_apsk_r005. The full campaigns at every roll-off have not
       run.
   * - 32
     - At P = 32 the preamble frequency estimate used the lag of P/16 alone
       and was about 1.15 times the Cramer-Rao deviation, so a 16APSK burst
       at 15 dB and 2% offset decoded BAD (top_phase).
     - medium
     - The estimate sums the angles of lags 1, P/32 and P/16 with fixed
       least-variance weights per preamble length.
     - estim_unit (RMS within 1.1 times the floating-point receiver's),
       top_phase. The pull-in range of the loop at P = 32 is measured by
       track_pullin, which fails for 16APSK at 15 dB.
   * - 33
     - The timing and drift estimates take their outer correlations half a
       symbol off the symbol times, where data symbols leak in as noise that
       does not fall with the Es/N0, so reports exceed the bounds of
       ``timing`` and ``drift`` at high Es/N0 and small roll-off.
     - medium
     - None yet. An estimator on on-time samples of the known symbols is
       needed (Pawcatuck-BDM Known Issues, section 4).
     - estim_accuracy, which fails
   * - 34
     - Ten slots behind a held report ring, with a ``WDOG_LIMIT`` of 4,000
       cycles on pbd_detect. A beat of pbd_estim held at the head of the
       shared filter queue blocks the samples of pbd_detect's read, and the
       watchdogs of pbd_estim, pbd_track and pbd_demap counted a waiting
       output as no progress, so watchdogs expired while the stream flowed.
     - medium
     - An item on offer counts as progress in every stage, and pbd_detect
       counts every sample written while its read waits behind pbd_estim.
     - top_flush_held_wdog, which still fails on its own timing margin, and
       top_wdog, top_wdog_slow, top_wdog_decode, top_wdog_detect

2 Multi-code-block bursts
=========================

The extension to bursts of up to nine code blocks changes the architecture,
so it was checked in the same way before its design work began, against the
whole architecture and the Pawcatuck-BDM Interface Specification. The faults
found are listed below. Each fix is in the architecture and the
specification. A row is closed once the tests and proofs that it names pass
on the integrated design. Row M6 was found after the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 29 20 8

   * - No.
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
     - Status
   * - M1
     - 16APSK, N = 1,786, P = 32, pilots off, A = 1,260 gives C = 2,
       K' = 666, Zc = 72 and E_r = 3,476, and both blocks run all 42 layers.
       At 11,000 decoder cycles per block the slot needs 22,000 cycles
       against 21,528 of air time, so the backlog grows and slots are dropped.
     - high
     - A block of full base graph 2 at 20 iterations must finish within
       10,400 cycles, setup and handoff included, which holds the layer cost
       near 11 cycles per iteration. The shift values are reduced once per
       burst, because every block shares the base graph and Zc.
     - ldpc_budget with the 10,400-cycle bound, and the throughput target in
       a top_mcb_* test on back-to-back bursts of this kind with early stop
       off
     - closed
   * - M2
     - C = 3 with block 0 in the decoder, block 1 queued and rate recovery
       waiting for a buffer for block 2. A flush marks three contexts flushed
       and pbd_out writes three reports for one descriptor, or waits forever
       for a last block. An overflow drop in the same state does the same.
     - high
     - Each block job carries its slot's sequence number and its block
       index. The slot's final status travels once, on one slot-end item
       from pbd_rrec that pbd_ldpc passes on in order behind the slot's
       blocks, and pbd_out writes the report only on that item.
     - top_mcb_flush (flush, overflow drop and reset in each split state),
       top_mcb_drop (overflow drop with a block of the dropped burst in the
       decoder queue), and the llr_store and out proofs of ``make formal``
       at C of 2 and 3 with a flush and a drop in each split state
     - closed
   * - M3
     - Overload at 32 iterations without early stop, 16APSK, N = 3,270,
       A = 2,490, C = 3, Zc = 88. The protect rule drops a slot whose first
       two blocks are already with the decoder, which decodes them anyway and
       so spends the time that later slots need.
     - medium
     - A drop is passed to the decoder. The LLR store gives up the queued
       blocks of the dropped slot, and pbd_ldpc abandons a running block of
       that slot at its next layer.
     - top_mcb_overload, which checks that the dropped slot's blocks are
       abandoned and that later slots decode
     - closed
   * - M4
     - A = 8,000 in a 4,096-symbol 16APSK burst gives C = 7, and the report
       has no room for a 14-bit copy of A next to the block count and the
       failed-block count, because only 4 bits are reserved.
     - medium
     - The copy of A leaves the report, and ``cb_last`` and ``cb_failed``
       take its place, 4 bits each. C is at most 9 under the acceptance
       checks.
     - The reference model checks both fields on every report of
       top_mcb_basic and top_mcb_fail
     - closed
   * - M5
     - py3gpp segments with Kcb of 3,840 and 8,448 and changes to base graph
       1 above A = 3,824. For A = 1,260 it gives C = 1 and Zc = 144 where the
       specification gives C = 2 and Zc = 72, so a generator built on it
       makes codes that the instance rejects or decodes differently.
     - medium
     - The generator and the reference model implement segmentation,
       base-graph choice and known bits from the specification and call
       py3gpp for one block at a time.
     - The generator self-check against the worked examples of the
       specification, section 6.7 (B = 1,281, 1,392 and 2,513, and known
       bits from a B + 24 C that is not a multiple of C), and top_mcb_basic
     - closed
   * - M6
     - C = 6 behind a full report ring, with block 0 held at pbd_out, block 1
       in the decoder, block 2 in the decoder queue and rate recovery filling
       block 3. A flush marks the queued job and pbd_rrec pushes the slot-end
       item, so two flushed items wait in the queue behind the held decoder.
       The flush end waits for an empty queue and the flush never ends.
     - high
     - The flush end waits for both buffers to be back with rate recovery,
       not for an empty queue. Every item queued during a flush is flushed
       and holds no buffer, so it only waits for pbd_out. ``STATUS.idle``
       still waits for an empty queue.
     - top_mcb_flush (flush behind the held ring), the held task of the
       llr_store proof of ``make formal``, and ``a_flush_held_bound`` in
       every top-level test
     - closed
