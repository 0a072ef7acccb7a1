..
   ============================================================================
   verification.rst : test plan, cover points and sign-off targets
   ============================================================================

######################################
Pawcatuck-BDM Verification Plan
######################################

1 Method
========

The block is verified against the Pawcatuck-BDM Interface Specification with
self-checking SystemVerilog testbenches in Verilator, with assertions on,
random initial state and a fixed seed (``SEED``, 1 by default). Each test
writes PASS or FAIL, and ``make test`` runs every test and counts the results.
A test that fails on the main branch is listed with its reason in the
Pawcatuck-BDM Known Issues, and only such a listed failure does not fail the
run. ``make run-<test>`` runs one test.

Stimulus and expected values come from Python generators (py3gpp 0.6.0 and
NumPy) at fixed seeds. They run at test time and write into the build folder.
Expected values come from these models or from an independent implementation
in the testbench, never from the design. The RTL assertions of every unit
(handshake stability, buffer ownership, FIFO credit and others) are active in
every test.

2 Unit tests
============

Every unit has a testbench of its own against an independent model. The
tests are listed below. Every test in the table exists and runs in
``make test``.

================= ============== ==============================================
Test              Unit           Checks
================= ============== ==============================================
common_secded     SECDED codec   every single-bit and double-bit error at
                                 every position
common_fifo       pbd_fifo       random traffic against a queue model, full
                                 throughput, depth 1
common_fifo_reg   pbd_fifo       the checks of common_fifo with ``REG_OUT``
                                 set at depths 1, 2, 3, 5 and 80, clears in
                                 0.5% of cycles, a push and a pop together
                                 with one word held
common_ecc_ram    ECC RAMs       clear after reset, read latency, single and
                                 double errors at every bit, scrub repair,
                                 scrub write-back cancelled by a functional
                                 write at each offset
common_ecc_stage  ECC RAMs       the checks of common_ecc_ram with the macro
                                 read stage (``READ_STAGE``), read latency
                                 three cycles
common_cordic     CORDIC         rotation and vectoring over the full range
                                 against real arithmetic, within error bounds
ctrl_unit         pbd_ctrl       access in the first cycle after reset, reset
                                 values, SLVERR cases, the LO/HI latch,
                                 counters, ECC events of two RAMs of one unit
                                 and of all eight RAMs in one cycle, W1C and
                                 the interrupt line,
                                 coalescing by count and timeout, flush by
                                 register, watchdogs, scrub ticks, commits
                                 before, during and after their superframe,
                                 ``PAY_SLOT`` reset value, read-back of
                                 every setting, strobes and the lock while
                                 enabled
plan_unit         pbd_plan       code parameters of 600 descriptors against
                                 an independent derivation, with one to nine
                                 code blocks, both base graphs, known bits
                                 and even and uneven E_r splits, the rate
                                 0.67 boundary above A = 3,824, the longest
                                 refused and shortest accepted burst at the
                                 rate cap for ten codes from K' = 30 to
                                 2,816 and C = 1 to 4, A at the
                                 limit of the 512- and 1,024-byte payload
                                 slots (settings 0, 1 and 3) and one bit
                                 over, the largest A in the 2,048-byte
                                 slot, ring wrap, backpressure, read
                                 errors and doorbells during a fetch; the
                                 cycles per descriptor; every reject
                                 reason, a parity-bad first descriptor,
                                 entries across the counter wrap, the stored
                                 end ageing out and kept across a flush, drop
                                 and flush marks, the protect pointer; the
                                 LLR row check with base graph 1 forced on
                                 19 entries of 36 to 68 columns
ingest_random     pbd_ingest     samples against a model, chunk readiness,
                                 round robin at chunk boundaries, cancels
                                 with end markers, counter jumps, gap marks
                                 on requests that meet skipped counters, a
                                 request inside a jump, the skip floor after
                                 five jumps, double-bit errors, start near
                                 the counter wrap, no sample during the
                                 clear, flush with open requests, the
                                 overflow holder order and a single drop
                                 pulse
mf_random         pbd_mf         outputs against a reference convolution for
                                 all four sets (two of them saturating) and
                                 both epochs, interleaved and separate
                                 chunks with backpressure, output rate and
                                 first-output latency
detect_unit       pbd_detect     decision, peak, second peak, timing and
                                 coarse frequency against a floating-point
                                 model for every hypothesis, fractional
                                 offsets near the low operating point, noise
                                 only, muted carrier, contention pairs,
                                 reject, gap, ECC, drop and flush cases, the
                                 search time against its budget, protect
                                 pointer and busy
detect_drop       pbd_detect     40 drops of a slot one cycle before its
                                 context is taken (context on offer), in the
                                 take cycle and one cycle after it, the last
                                 two with the slot before held at the output
                                 or not: the drop reason on the context,
                                 every read made after the drop ended by a
                                 cancel, no read open and the protect pointer
                                 released once the context is offered, and
                                 the slot that follows detected as the model
                                 gives and read inside its read span, also
                                 with a drop of another slot of the same
                                 read tag in its take cycle
estim_unit        pbd_estim      timing, frequency, phase and drift RMS
                                 errors per group within 1.25 times the
                                 floating-point model plus one report step
                                 (phase within 1.1 times the model plus 20),
                                 symbol-rate offsets of 0
                                 and plus or minus 50 ppm on 4,096-symbol and
                                 300-symbol bursts, the error of the last 64
                                 symbols of every burst within 1.2 times the
                                 model's plus 0.02, start offsets of plus and
                                 minus 8 symbols with carrier offsets of plus
                                 and minus 2%, the time from the end of the
                                 preamble read to the estimate against the
                                 1,500-cycle budget for each preamble length,
                                 ``drift`` of every burst at 0 dB or
                                 more within its bound, P = 32 to 128 at
                                 coefficient set 2, symbol stream order,
                                 count, end flags and decisions, drop, flush,
                                 gap and skipped slots, the busy flag on
                                 every cycle a slot is held, the decision
                                 of the postamble gate against the
                                 refinement rule on every burst (section
                                 2.2), and the RMS frequency error of the
                                 P = 32 bursts that the postamble does not
                                 refine within 1.1 times that of the
                                 floating-point receiver on the same bursts
                                 (57 bursts at 15 and 16 dB, 46 of them
                                 from a generator of their own)
estim_accuracy    pbd_estim      the cases of estim_unit, then 208 bursts
                                 at each roll-off (section 2.1): RMS timing
                                 and drift errors within 1.25 Cramér-Rao
                                 deviations per group and every report
                                 within its bound
estim_bounds      pbd_estim      the cases of estim_unit, then 29 bursts
                                 at 25 to 33 dB on coefficient sets 0 and 1
                                 at 250 LSB RMS: ``freq``, ``timing`` and
                                 ``drift`` of each within its bound, with
                                 the refinement rule deciding whether the
                                 ``freq`` bound counts the postamble
estim_gate        pbd_estim      the cases of estim_unit, then 24 bursts at
                                 the threshold of the refinement rule at
                                 250 LSB RMS, 20 of them with P = 96 and
                                 16 of those drawn at 27 to 31 dB with
                                 carrier offsets of 1.7 to 2% (section
                                 2.2): the gate decision and
                                 ``freq``, ``timing`` and ``drift`` of each
                                 within its bound
estim_drop        pbd_estim      the drops of detect_drop, also during the
                                 symbol stream of the slot before, with no
                                 stream for a dropped slot. The slot that
                                 follows has ``freq``, ``timing`` and
                                 ``drift`` within their bounds, every read
                                 inside its read span and run to its end,
                                 and its whole symbol stream, with decisions
                                 checked at 20 dB
estim_flush_held  pbd_estim      the same run with the next stage held from
                                 the flush start until 50 cycles after the
                                 flush end, which comes once the stage is
                                 idle or busy with ``flush_wait_o`` 1 for 16
                                 cycles, and at least one such end with the
                                 stage still busy
track_esn0        pbd_track      Es/N0 bias at 0 to 15 dB, P = 64 and 128,
                                 pilots off
track_esn0_pilots pbd_track      Es/N0 bias with pilots on, P = 32 measured
                                 and listed only
track_mods        pbd_track      phase tracking of every modulation, pilots
                                 on and off
track_mods_bp     pbd_track      the same with output backpressure
track_pilots      pbd_track      every data-region length modulo 64, 64
                                 back-to-back bursts against the budget of 4
                                 cycles per symbol on every stream
track_uw          pbd_track      ``uw_errors`` and ``uw_ok`` for 0 to 7
                                 flipped unique-word symbols
track_drop_bp     pbd_track      drops at every phase of a slot, with
                                 backpressure
track_overlap     pbd_track      drops in and after the preamble of a slot
                                 taken while the slot before finishes, and a
                                 context with a reason in that place
track_overlap_bp  pbd_track      the same with backpressure
track_flush       pbd_track      flushes at every phase of a slot and at each
                                 cycle after the last input symbol, where a
                                 slot that the stage still holds may end
                                 flushed
track_flush_bp    pbd_track      the same with backpressure
track_flush_held  pbd_track      the flushes of track_flush with the next
                                 stage held from the flush start until 50
                                 cycles after the flush end, which comes
                                 once the stage is idle or busy with
                                 ``flush_wait_o`` 1 for 16 cycles, every
                                 item checked after the release, and at
                                 least one such end with the stage busy
track_held_bp     pbd_track      track_flush_held with backpressure
track_rate        pbd_track      cycles per symbol on a 4,096-symbol burst
                                 against the budget of 4, pilots off
track_rate_pilots pbd_track      the same with pilots on
track_apsk        pbd_track      16APSK tracking at the reset loop gains,
                                 pilots on, residual frequency of either sign
track_apsk_dd     pbd_track      the same with pilots off
track_pullin      pbd_track      pull-in range of the loop without pilots at
                                 P = 32, residual frequency of 0.25 to 1.5
                                 times the bound of ``freq`` in both signs,
                                 every constellation at the 10% point of
                                 its P = 32 pilots-off code and 16APSK at
                                 15 dB, every burst within the bound in lock
                                 (no 64-symbol mean phase error after the
                                 first 256 data symbols at half the
                                 decision limit or more)
track_pullin_long pbd_track      the same sweep for 16APSK at 15 dB with
                                 P = 64, 96 and 128
track_demap_chain pbd_track and  pbd_track into pbd_demap, LLR signs against
                  pbd_demap      model LLRs for every modulation
demap_llr         pbd_demap      LLRs of all four constellations against
                                 exact max-log values, saturation, rate
                                 within each slot
demap_llr_bp      pbd_demap      the same with backpressure
demap_flush       pbd_demap      flushes at every phase of a slot
demap_flush_bp    pbd_demap      the same with backpressure
demap_flush_held  pbd_demap      the flushes of demap_flush with the next
                                 stage held as in track_flush_held
rrec_offsets      pbd_rrec,      LLR buffer contents against a model for
                  pbd_llr_store  lengths of -1, 0 and +1 symbols around the
                                 non-filler span, Qm of 2 to 4 and small Zc
rrec_offsets_gaps pbd_rrec       the same with source gaps and slow decoder
                                 pops and releases
rrec_mix          pbd_rrec       data, not-detected, late, gap and overflow
                                 slots, all-zero and saturating LLRs,
                                 correctable upsets, four cursors that end
                                 their rows on the same beats, and a
                                 three-block slot dropped on ``drop_i``
                                 while its block 1 fills, with the decoder
                                 model taking and holding block 0 of that
                                 slot without random delays
rrec_flush        pbd_rrec       flush with one buffer queued and the other in
                                 the decoder
rrec_rate         pbd_rrec       cycles per symbol for every Qm
rrec_reset        pbd_rrec       reset in mid-traffic, next context in the
                                 first cycle after reset
rrec_owner        pbd_llr_store  blocked decoder-side accesses trip exactly
                                 the expected ownership assertions
rrec_blocks       pbd_rrec,      block buffers and jobs for C of 1 to 9,
                  pbd_llr_store  uneven E_r, known bits, both base graphs,
                                 every Qm, a block of zero LLRs, dropped
                                 last beats inside a later block
rrec_blocks_wait  pbd_rrec       the same with source gaps and a decoder
                                 that holds each buffer 2,500 cycles, so
                                 blocks wait for a buffer
rrec_flush_push   pbd_rrec,      a flush that starts in the first cycle in
                  pbd_llr_store  which block 0 of a slot is offered to the
                                 decoder queue with its buffer
rrec_split_*      pbd_rrec,      a flush or a drop of one slot in each split
                  pbd_llr_store  state: block 0 decoding with block 1
                                 filling (``fill``), block 0 queued behind
                                 the previous slot's decode (``queued``),
                                 block 0 decoding with block 1 queued and
                                 the wait for block 2's buffer (``wait``),
                                 block 0 waiting on a full queue
                                 (``blocked``), block 0 decoding with the
                                 writes of block 1 draining (``close``), and
                                 for a flush only, block 0 decoding with
                                 block 1 and the slot end queued
                                 (``ended``). ``rrec_split_reset``
                                 resets with block 0 decoding and block 1
                                 filling.
ldpc_basic        pbd_ldpc       decoded bits, iterations, syndrome and CRC
                                 against a bit-true model, contexts without a
                                 buffer, early stop on and off, bad CRC, a
                                 double-bit error in the check memory
ldpc_sweep        pbd_ldpc       both base graphs and all eight lifting sets
                                 with random layers and iteration limits,
                                 with backpressure, and four uncorrectable
                                 LLR words after convergence and in the
                                 first iteration, rebuilt as the model does,
                                 and flushed blocks without a buffer, which
                                 must release none
ldpc_budget       pbd_ldpc       20 iterations of full base graph 2 on
                                 back-to-back blocks of two-block bursts at
                                 Zc = 72 and 128 and single blocks, and of
                                 base graph 1, against the job and iteration
                                 budgets
ldpc_flush        pbd_ldpc       flushes at random points of a decode,
                                 with bursts of two and three blocks
ldpc_blocks       pbd_ldpc       bursts of C = 1 to 9 over both base graphs
                                 with slot ends, known bits 0 to 4, CRC24B per
                                 block, a weak block, a block with a bad
                                 CRC24B and flushed blocks handed back unread
ldpc_table        pbd_ldpc       a double-bit error in the shift table kept
                                 between blocks of one code, flagged on the
                                 next block, and a table filled again for
                                 the block after, which must decode as the
                                 model does
ldpc_drop         pbd_ldpc       drops of the running block's slot in setup
                                 and in decode, abandoned within 200 cycles,
                                 with the slot's queued block flushed, and
                                 bursts after them that must decode
ldpc_stop         pbd_ldpc       early stop after the first iteration whose
                                 hard decisions meet every check, on
                                 noiseless blocks that must stop after one
                                 iteration (among them A = 189 on base graph
                                 2 at Zc = 28), at limits of one and two
                                 iterations, on noisy blocks, on a block
                                 whose next iteration would change payload
                                 bits after the stop, and on uncorrectable
                                 LLR words read in the iteration that checks
                                 the stop, at the first read of a row and at
                                 a later one
ldpc_stop_ecc     pbd_ldpc       an uncorrectable LLR word found by a read of
                                 the iteration after the checking one, made
                                 before the stop ends the decode, which must
                                 flag the block, the same block again
                                 without the error and with a corrected
                                 error at that read, which must flag it
                                 corrected, and an uncorrectable word at the
                                 collection read of a payload row after a
                                 stop and after a decode run to its limit,
                                 whose lanes must read as zero
ldpc_store_take   pbd_ldpc,      the real store and decoder, with a drop of
                  pbd_llr_store  the slot or a flush start in the cycle in
                                 which the decoder takes block 0 with its
                                 buffer, a drop there followed by a flush
                                 start in the next cycle, and a drop there
                                 while block 1 of the slot is pushed with
                                 the other buffer. Such a job must not be
                                 decoded or read, the decoder must release
                                 a buffer taken in the drop cycle in the
                                 next cycle and none taken in a flush
                                 start, and every buffer handed to the
                                 decoder side must come back once
out_unit          pbd_out        slots from a model of the packing and CRCs,
                                 C = 1 to 9 at every payload slot setting,
                                 known bits, weak, silently wrong and
                                 flushed blocks, bits past A zero, ring full
                                 with a staged block, error and slow
                                 responses, a flipped staging bit caught by
                                 the CRC recheck, the 4 KB rule, the
                                 300-cycle budget on single blocks
================= ============== ==============================================

2.1 Timing and drift accuracy
-----------------------------

``estim_accuracy`` runs the estim_unit binary on the cases of estim_unit,
followed by three groups of bursts at each of the roll-offs 0.05, 0.1, 0.2
and 0.35. The generator shapes and filters each burst with the roll-off of
its group, and the testbench sets ``mf_sel`` of the bank of each slot to
match. Carrier offset, phase and start are drawn for every burst. The groups
are listed below.

====== ==== ====== ====== ================================
N      P    Es/N0  Bursts Symbol-rate offset
====== ==== ====== ====== ================================
4,096  128  20 dB  48     plus and minus 50 ppm in turn
500    64   30 dB  96     0
1,000  128  12 dB  64     uniform within plus and minus 50
                          ppm
====== ==== ====== ====== ================================

The expected values are the timing and drift sent by the generator,
unrounded, with the drift saturated like the field. Each error is divided by
the standard deviation behind its bound in section 4.5 of the Pawcatuck-BDM
Interface Specification, computed by the testbench from the known symbols,
the Es/N0 and the roll-off of the burst, with one step squared over 12 added
to the variance for the rounding of the report. A group fails when the RMS of
these ratios exceeds 1.25 for timing or drift, or when any report lies
beyond its bound. An estimator at 1.25 deviations exceeds the bound of five
deviations on about 6e-5 of bursts. For Gaussian errors the RMS of n ratios
has a relative standard error of about 1/sqrt(2n), 10% for 48 bursts, 9% for
64 and 7% for 96, so an estimator at the Cramér-Rao bound stays below the
margin in a group of 48 with a probability of about 99.3%, and one at 1.5
deviations fails it with about 95%. The same RMS of the floating-point model
of the unit test is printed beside that of the RTL, to tell a limit of the
algorithm from a fault of the arithmetic. The run takes about 30 seconds of
generation and 16 seconds of simulation on one core. The results are given
in section 3.6 of the Pawcatuck-BDM Design Description, and the test is a
known failure.

2.2 Refinement rule
-------------------

The refinement rule of section 4.5 of the Pawcatuck-BDM Interface
Specification shows at the ports only through ``freq``, where a refinement
skipped near the threshold moves the report by about one standard deviation
of the preamble estimate and so exceeds the bound on only some bursts. The
testbench of pbd_estim therefore reads the decision of the gate inside the
design (``refine`` of ``pbd_estim_solve``) when the context leaves, for every
burst without a drop, flush, gap or skip flag. The generator gives each burst
a rule code from the Es/N0 sent, with 48 D^2 / P^3 compared with 100 in
integers. Where the bound of ``freq`` counts the postamble (an Es/N0 of at
least 192 D^2 / P^3 and a threshold of at most 20 dB) the gate must use it,
and where the threshold lies above 20 dB it must not, because the estimate
is held at 20 dB. The check needs no margin, because the first case lies at
least 6 dB above the threshold. Every run must reach both cases.

The floating-point model of the unit test forms C of the gate in the same
8-symbol blocks, and below 22 dB its estimate lies within 0.08 dB of the
design's on the bursts of estim_accuracy. Close to the threshold the two
can still decide differently. The generator therefore writes the model's
frequency and phase for both branches, with the margin of its held
estimate to the threshold. Where the design decides otherwise and that
margin is at most 0.25 dB, the testbench compares the design with the
model's other branch, and further from the threshold a different decision
fails. For the
bursts of estim_bounds and estim_gate the testbench also prints the
threshold and the preamble Es/N0 of the gate, ``r / (1 - r)`` from its
ratio.

``estim_gate`` appends 24 bursts to the cases of estim_unit, generated with
seed 9. The bursts listed below have fixed parameters, and a start,
carrier offset or symbol-rate offset not given is drawn.

======== ======== ==== ====== =========== ============= ==========
Roll-off Es/N0    P    N      Threshold   Carrier       Rule
======== ======== ==== ====== =========== ============= ==========
0.05     26.8 dB  96   1,338  19.50 dB    0.01998       must use
0.2      31.7 dB  96   1,408  19.96 dB    0.014346      must use
0.1      29.0 dB  32   285    19.99 dB    drawn         must use
0.35     30.0 dB  64   779    20.00 dB    drawn         must use
0.05     31.0 dB  96   1,413  20.00 dB    -0.0195       must use
0.2      28.0 dB  128  2,162  20.00 dB    drawn         must use
0.1      31.0 dB  64   780    20.01 dB    drawn         must not
0.35     30.0 dB  96   1,414  20.00 dB    drawn         must not
======== ======== ==== ====== =========== ============= ==========

The first burst also starts -5.217 symbols late at -42.4 ppm. The
thresholds of the four bursts from the third are 99.8 to 99.998 in linear
terms, and those of the last two 100.27 and 100.05. The 16 bursts that
follow have P = 96, Es/N0 uniform from 27 to 31 dB, N uniform from 1,100
to 1,413 (thresholds of 17.7 to 20 dB), carrier offsets of 1.7 to 2% of
either sign and the four roll-offs in turn. The results of ``make
run-estim_gate`` are listed below.

========================================================== ====================
Result                                                     Value
========================================================== ====================
Bursts that must use the postamble, over the whole run     40, all used
Bursts that must not use it, over the whole run            81, none used
Threshold bursts beyond a bound                            0 of 24
Preamble Es/N0 of the gate, P = 96 at offsets of 1.4 to 2% 24.6 to 30.5 dB
Estimate at P = 96, from the end of the preamble read      at most 1,126 cycles
========================================================== ====================

The rate recovery model is cross-checked against a direct NumPy
implementation of sections 5.4.2.1 and 5.4.2.2 of TS 38.212. The decoder
model is written from the decoder description, and its code blocks are
encoded with py3gpp. The decoder and output tests segment their bursts by the
rules of the interface specification and call py3gpp per block only. The
output test computes CRC24A and CRC24B with its own shift register and packs
the payload from the specification, independently of the decoder model.

3 Top-level tests
=================

3.1 Testbench
-------------

The top-level testbench contains the following models of the outside devices:

* a channelizer model that replays pulse-shaped bursts with AWGN, carrier and
  timing offset and phase noise, quantized to 12 bits, and that can skip
  samples or jump the counter at set points
* a controller model that writes registers and plans, consumes reports and
  services the interrupt, and that sets every watchdog limit to the suggested
  131,072 cycles unless a test sets its own (the scrub is on only in
  top_scrub and top_scrub_meet)
* an AXI4 memory model with random backpressure on every channel, which
  checks the 4 KB rule, the write strobes, at most four outstanding write
  bursts, and on every manager channel that a valid stays asserted with a
  stable payload until its handshake.

Errors are planted by an injection module that flips bits of the simulation
arrays inside the SECDED RAM wrappers of instance 0 by hierarchical reference.
It finds the word to flip by comparing snapshots of an array, or by watching
the write requests at the ports of a wrapper, so the sample word just written
or the LLR row, check record, shift table entry and Q buffer entry the decoder
has just written are chosen without knowledge of the address map.

For the scrub the injection module compares the requests at the ports of each
two-port wrapper with those at its array. An array read that no functional
read asked for is a scrub read, and an array write that no functional write
asked for is a scrub write-back. It can plant a single-bit error in the word
of a scrub read just before that read, at most one plant per unit within 128
cycles so that the ECC events of two plants never fall in one cycle. A
functional write of that word after the scrub read is a meeting. The module
counts meetings, and top_scrub_meet fails if none occurred. After a meeting
any write-back of the word fails the test, and a write-back without a meeting
must store exactly the word as it was before the plant.

A passive monitor per instance feeds one transaction-level reference model per
instance, which maps every descriptor to its expected report and payload. The
reference model follows the register writes and the superframe commits, and
checks the gap, overflow and flush rules against the samples sent. It holds
the skip ranges and the skip floor of section 2.2 of the Pawcatuck-BDM
Interface Specification, and accepts a GAP drop of every slot whose window
starts below a floor, because whether the remaining reads of that slot
started below the floor is not visible at the ports. The
scoreboard checks one report per descriptor in ring order, the ring index and
slot, the descriptor copies, the reject reasons, the fields of stages the slot
did not reach, and the payload of every report marked good. The generator and
the testbench derive the code parameters independently and must agree. A
reset of one instance also resets that instance's port of the memory model
and its controller model.

Every burst sent at 10 dB or more must decode, and its report is checked as
below.

================ ==========================================
Field            Check
================ ==========================================
iterations       at most the limit, exactly it without
                 early stop
uw_errors        at most ``SH_UW_THR``
================ ==========================================

The measurement fields (``freq``, ``timing``, ``drift`` and ``esn0``) of
every burst reported with ``esn0_valid`` set at 0 dB or more are checked
against the bounds of section 4.5 of the Pawcatuck-BDM Interface
Specification. The model computes each bound per burst from the burst length,
preamble, pilots and Es/N0, the roll-off of the coefficient set in use and the
phase noise of the channel. The channelizer model records for every slot the
timing, carrier and symbol-rate offsets and the phase noise as sent. The
floating-point receiver checks its own estimates against the same bounds
(``float_rx.py --accuracy``). Both take rho_i as 30 dB and the limit as
15 dB for every set, and rho itself in the variances of ``freq``, ``timing``
and ``drift``, so they check these three fields at every set, and ``esn0`` at
set 0, more strictly than section 4.5 does. A slot that another burst of the plan
overlaps (the second terminal of a contention slot) is not checked against
the bounds, and the model logs each slot it leaves out.

The checks of every top-level test include three invariants. Every accepted
plan entry yields exactly one report in slot order, which the scoreboard
checks. No payload is marked good without both syndrome and CRC passing,
which the scoreboard checks on every report. Each LLR buffer is owned by
exactly one of rate recovery and the decoder, which the assertions of
pbd_llr_store check.

3.2 Tests
---------

The top-level tests are listed below. Every test in the table exists and runs
in ``make test``.

=================== ===============================================================
Test                Checks
=================== ===============================================================
top_e2e_qpsk        QPSK bursts on base graph 2 at 8 and 1 Msym/s, every one good
top_e2e_dual        the same plan on two instances sharing the memory model
top_reset           reset at each AXI phase (read address, inside a read burst,
                    write address, inside a write burst, waiting for a write
                    response), a register read in the first cycle after reset
                    and its ready within four cycles, then a clean decode
top_regs            reset values, unmapped addresses, read-only and static
                    registers, SLVERR on a pending commit, W1C, the LO/HI latch
top_commit          sets committed before, during and after the prefetch of their
                    superframe, a superframe without slots, a parity-bad first
                    descriptor, the bank each slot used
top_reject          parity, every unsupported rule, overlapping, touching and
                    out-of-order entries, bursts across the counter wrap, a late
                    entry, and an 8PSK burst on base graph 1 followed by a
                    pi/2-BPSK entry on base graph 1 that starts inside it
                    (REJECTED, OVERLAP)
top_muted           muted carrier with P = 64 and 128, an empty slot, good bursts
                    around them
top_b2b_long        back-to-back 1,000- and 4,096-symbol bursts after an idle
                    stretch, with decoys one buffer length earlier
top_wrap            back-to-back bursts with the counter wrap inside a search
                    window
top_overflow        overflow behind a report ring held full, every drop reported,
                    later slots good
top_overflow_early  the same, ring released after the first drop
top_overflow_mid    the same, ring released after the third drop
top_flush           flush while one slot decodes, one is in the front end and one
                    waits, the idle bound, a payload burst held across the flush,
                    restart
top_gap             counter gaps inside a burst, where two read spans overlap,
                    outside every span and in a search window, the gap and drop
                    counters
top_skip            a slot whose whole read span lies in counters skipped by a
                    jump, over a decoy burst of the same code one buffer
                    earlier, and a slot that loses the end of its burst to a
                    jump whose gap lies past its span, both dropped with GAP
top_idle_overlap    a counter jump and a long idle stretch, entries after them
                    accepted
top_drift           4,096-symbol 16APSK and 8PSK bursts at 20 dB with symbol-rate
                    offsets of +50, -50 and 0 ppm, decoded, ``drift`` and the
                    other measurements within their bounds
top_window          bursts at timing offsets of 0, plus and minus 7.75, 8 and 8.25
                    symbols between neighbours at 8-symbol guards, decoded, with
                    ``timing`` within its bound
top_corner_offset   carrier offsets of plus and minus 2% for QPSK and 16APSK with
                    P = 64 and 128, pilots on and off, 1,000-symbol bursts, and
                    for 300-symbol QPSK with P = 32 and 4,096-symbol 16APSK with
                    pilots off, decoded, ``freq`` within its bound
top_phase           carrier offsets of plus and minus 2% with P = 32 and pilots
                    off at 15 dB, 16 bursts of 1,000 and 12 of 4,096 symbols,
                    every constellation at a code rate near 0.47 in the
                    2,048-byte payload slot, every burst GOOD with the model's
                    payload, ``uw_errors`` within the limit and ``esn0`` and
                    the other measurements within their bounds
top_regress_1       random plans on two instances sharing the memory model, built
top_regress_2       to reach every MODCOD transition with every outcome, each
top_regress_3       instance reset at random intervals, a run of slots flushed
                    by repeated flushes, random backpressure, every report
                    checked by the model of its instance (seeds 1, 2 and 3,
                    section 3.3)
top_ecc             single- and double-bit errors planted in the sample buffer
                    (data region, before the second pass), in the LLR buffer
                    and the check memory while the decoder runs, the
                    double-bit LLR error just after a decoder write of its
                    row, report flags and outcome of each slot, GOOD for the
                    slot with the double-bit LLR error, and the ECC counters
top_wdog            detection watchdog flush with the sample stream held and a
                    payload burst held after two beats, the flush bound, the
                    burst completed, every report in ring order, restart at the
                    next slot, then pbd_out watchdogs on withheld B responses
                    and withheld W ready without a flush
top_wdog_slow       a 1,000-symbol burst at 0.25 Msym/s with the suggested
                    watchdog limits decoded without an expiry, then the stream
                    held inside the next burst until the pbd_estim watchdog
                    expires, no earlier than its limit, and that burst flushed
top_wdog_decode     a ``WDOG_LIMIT`` of 4,000 cycles on pbd_estim, the stream
                    held in the data region of the next slot while a pi/2-BPSK
                    slot decodes all 42 layers of base graph 2 at 32
                    iterations, write addresses held until the flush is seen,
                    the expiry no earlier than the limit, the flush ended
                    within 32,000 cycles of the expiry, both slots FLUSHED,
                    the next slot good and ``STATUS.idle`` 1 once every slot
                    is reported
top_wdog_detect     0.25 Msym/s with a ``WDOG_LIMIT`` of 4,000 cycles on
                    pbd_detect: a burst whose search window takes about 60,000
                    cycles to arrive decoded without an expiry, then the
                    stream held in the search window of the next burst, the
                    expiry no earlier than the limit, that burst FLUSHED and
                    the next one good
top_cover           one decoded slot for every lifting size of each base graph
                    that the code rules allow, every pilot layout, QPSK and
                    16APSK codes whose data symbols lie 1 to 4 symbols on
                    either side of the non-filler length of the circular
                    buffer, and a descriptor fetched with an error response
top_contention      two terminals 2 dB apart in one contention slot, 12 and
                    3 symbols apart, the collision flag and a good payload only
                    from the stronger, one terminal alone, an empty contention
                    slot
top_irq             report coalescing by count and by timeout, the pending count
                    cleared by a write of one, masks, W1C, then service by the
                    controller model
top_mixed           all four constellations and preamble lengths, pilots on and
                    off, a base-graph and lifting-size change on every slot,
                    early stop on and off at 6 to 20 iterations committed per
                    superframe, 8 and 0.25 Msym/s, the counter wrap inside a
                    burst, random backpressure
top_rolloff         the four roll-off sets switched by superframe commits,
                    16APSK bursts at 20 dB
top_flush_random    five register flushes at random points under traffic, each
                    ended within 32,000 cycles
top_scrub           scrub at 256 cycles corrects single-bit errors planted in
                    words no slot reads in both LLR buffers and both check
                    memories, then decodes with the scrub on
top_ecc_ldpc        single- and double-bit errors planted in the shift table
                    after its write at the setup of a decode and in the Q buffer
                    after a write during the decode, 32 iterations, report flags
                    and outcome of each slot, three clean slots after them, the
                    ECC counters and ``IRQ_STATUS.error``, and no scrub access
                    seen with the scrub off
top_scrub_meet      scrub at 256 cycles under 14 back-to-back 400-symbol slots
                    decoded at 32 iterations, a single-bit error planted before
                    scrub reads of both LLR buffers and all four decoder
                    memories, no write-back after a meeting, every write-back
                    restoring the word, every slot GOOD, the ECC counters at
                    least the number planted, and at least one meeting
top_idle_poll       ``STATUS.idle`` polled every 24 cycles while the first payload
                    write is held after two beats and bursts and empty slots
                    pile up behind it, 0 whenever three or more slots are past
                    their window and unreported, 1 once drained
top_ecc_multi       single-bit, double-bit and mixed errors planted in one cycle
                    in the same word of both LLR buffers and found by the scrub,
                    each ECC counter moving by exactly the number of buffers in
                    error, ``IRQ_STATUS.error``
top_out_budget      per-slot time of pbd_out on a decoded slot that waits for it,
                    report response to report response less the cycles held by
                    the memory model, at most 300 cycles without and with
                    backpressure (60% ready, latency up to 8)
top_b2b_p128        120 back-to-back 192-symbol bursts with P = 128 of every
                    constellation at 8 Msym/s and 8-symbol guards, none dropped,
                    every one GOOD with the model's payload, reports in order
top_pilots_off      one random pilots-off burst for each constellation and
                    preamble length, up to 4,096 symbols, 3 dB above the
                    floating-point receiver's 10% point of its code, every one
                    GOOD
top_flush_held      ten 200-symbol QPSK slots behind a report ring of two held
                    full, a ``CTRL.flush`` write in the search window of the
                    last, the flush ended within 32,000 cycles with the ring
                    still held, one report per descriptor in ring order,
                    finished slots before flushed ones and the last FLUSHED,
                    two slots queued across the flush and two posted after
                    the drain GOOD, ``STATUS.idle`` 1 at the end
top_flush_held_wdog the same pile-up with a ``WDOG_LIMIT`` of 4,000 cycles on
                    pbd_detect and the stream held for 60,000 cycles in the
                    search window of the last slot, no expiry before the
                    stream stops, one expiry no earlier than the limit after
                    it, the flush ended within 32,000 cycles of the expiry
                    while the stream and the ring are held
top_rate_cap        six codes, each in the shortest burst that the rate cap of
                    the acceptance checks allows and in a burst one symbol
                    shorter that passes every other check, base graphs 1 and
                    2 at Zc = 5, 11, 15, 30, 48 and 72 (two code blocks), the
                    shorter entry REJECTED with reason UNSUPPORTED and zero
                    code fields, its neighbour GOOD at 30 dB, every report in
                    ring order
top_rate_cap_decode codes with K' + 2 Zc = E_0 at 30 dB, QPSK on base graph 2
                    at Zc = 5, 6, 7 and 8 (K' = 6 Zc), pi/2-BPSK at Zc = 5,
                    and QPSK on base graph 1 at Zc = 15 and 16 (K' / E_0 of
                    11/12), every one GOOD
top_freq_gate       an 8PSK burst of N = 572, P = 64, pilots on and A = 624 at
                    26.6 dB, 7.182 symbols late, 0.01716 cycle per symbol and
                    -16 ppm on coefficient set 0, a 16APSK burst of N = 257
                    and P = 128 at 32.5 dB on set 1, and 12 random bursts with
                    P = 32 and 64 at 25 to 33 dB on sets 0 and 1 whose
                    ``freq`` bound counts the postamble, every one GOOD with
                    every measurement within its bound
top_freq_p96        three bursts with P = 96 and pilots on whose threshold
                    48 D^2 / P^3 is 19.50, 19.996 and 19.96 dB, at 26.8, 28.0
                    and 31.7 dB on sets 0, 1 and 2, and 24 random bursts with
                    P = 96 and pilots on at 27 to 31 dB on sets 0, 1 and 2,
                    with the threshold from 19.5 to 20 dB, carrier offsets of
                    1.5% to 2% of either sign and timing offsets off the
                    sample grid, every one GOOD with every measurement within
                    its bound
top_timing_bounds   three bursts at 30.9 to 32.0 dB on sets 0 and 1 with
                    timing offsets of -5.2 to +7.7 symbols and symbol-rate
                    offsets of -1.8 to -22.4 ppm, and 24 random bursts of 200
                    to 1,200 symbols at 25 to 33 dB on sets 0 and 1 with
                    timing offsets up to 7.9 symbols, carrier offsets up to
                    2% and symbol-rate offsets up to 50 ppm, every one GOOD
                    with every measurement within its bound
top_bounds_sweep    the two fixed bursts of top_freq_gate, and 24 random bursts
                    on each of the four coefficient sets, one for each
                    constellation, preamble length of 32, 64 and 128 and pilot
                    setting, at 12 to 33 dB with timing offsets up to 8
                    symbols, carrier offsets up to 2% and symbol-rate offsets
                    up to 50 ppm, every one decoded with ``esn0_valid`` set and
                    every measurement within its bound
top_early_stop      the shadow set at its reset values, a pi/2-BPSK burst of
                    N = 393, P = 64, pilots on and A = 189 at 30 dB and five
                    pi/2-BPSK and QPSK bursts at 20 dB on both base graphs,
                    each GOOD after exactly one iteration with
                    ``syndrome_ok`` set
=================== ===============================================================

Every top-level test ends by reading every statistics and error counter and
comparing it with the reference model, which counts the reports since the last
reset by outcome and flag, the AXI write errors and the counter gaps. A test
that causes watchdog expiries sets their number. The ECC counters must be
zero unless a test plants errors, and then at least the number planted,
because a word read twice counts twice.

The five tests of the table from top_idle_poll to top_pilots_off work as
follows.

* top_idle_poll takes the bench's count of slots whose window began at
  least 400 samples before a ``STATUS`` read and that have no report after
  it. pbd_out works on one slot at a time. Allowing one more slot on its way
  into pbd_out, three or more such slots put at least one in a stage from
  pbd_detect to pbd_ldpc, and ``STATUS.idle`` must read 0. With fewer the
  test does not judge the bit.
* top_ecc_multi relies on the scrub reading the same word of the two LLR
  buffers, which have the same depth, in the same cycle. The test prints the
  cycles of the two write-backs, which shows whether that held. Functional
  reads of both buffers in one cycle cannot be aimed at from the ports.
* top_out_budget holds the write responses of the first slot of a pair
  until the second slot has been decoded for 20,000 cycles. The time from
  the first report's write response to the second's then covers everything
  pbd_out does for the second slot (taking the decoded slot, staging, the
  payload and report writes and their responses) and the retirement of the
  first. A cycle is charged to the memory model when it refuses a valid
  address or data beat, or when a burst has all its beats and the model
  presents no response while the instance presents nothing. The start of
  pbd_out's work on a slot is not visible at the ports, so only slots that
  were waiting for pbd_out are measured.
* top_b2b_p128 checks that no burst is dropped. The Pawcatuck-BDM Design
  Description gives no observation point for the time from the last
  preamble sample to the estimate of pbd_estim at the top level, so the
  estimation budget is not measured there. The test prints the report lag
  behind the burst end over the first and last ten bursts.
* top_pilots_off draws its codes once from a fixed seed in
  ``dv/gen/pbd_scenarios_status.py``. The 10% points of the floating-point
  receiver for those codes are generated by ``dv/gen/pilots_off_points.py``
  into ``dv/gen/pbd_pilots_off_points.py``, with the campaign register
  settings and up to 0.5% carrier offset. The script climbs in 1 dB steps
  on 5 bursts until half of them decode, then measures 12 bursts per 0.5 dB
  point, so each point is known to about half a decibel. Pilots off, the
  floating-point receiver itself needs 9.9 to 19.9 dB at P = 32 on these
  codes. The run uses a unique-word
  limit of 16, because near these points a decodable burst can have more
  unique-word errors than the default limit allows.

top_phase sends the case of finding 10 of the Pawcatuck-BDM Design Review.
With P = 32 the postamble would refine ``freq`` only where 48 D^2 / P^3 is
at most 20 dB, and it is 31.4 dB for N = 1,000 and 43.9 dB for N = 4,096, so
the frequency comes from the preamble alone. At 15 dB the Cramér-Rao
standard deviation of that estimate is 25 in 2^-16, a phase walk of 0.4
cycle across a 1,000-symbol burst and 1.6 cycles across a 4,096-symbol one,
and without pilots only the loop removes it. A loop that slips rotates the
symbols after the slip, so the decode fails, and the unique word is in error
where the slip lasts to the postamble. The sign of the offset alternates
over the constellations and flips every four bursts, so each length holds
both signs equally often. With 28 bursts a branch error on 5% of bursts
shows in at least one burst with a probability of 76% (56% over the 16
bursts of 1,000 symbols and 46% over the 12 of 4,096). The number of long
bursts is set by the run time, which was 138 processor seconds in
``make run-top_phase`` on a loaded machine. The floating-point receiver
(``float_rx.py --accuracy``) decodes all 28 bursts of seed 1 GOOD with
every measurement within its bounds. The RTL decodes all 28 GOOD at seeds 1,
2 and 3. The 16APSK burst of tag 1 (seed 1, 1311 in 2^-16 sent) is
reported at 1283 and decodes in 3 iterations. The estimate of 1251 that the
P/16 lag alone gave it lost that burst, which the loop does not pull in
(``make run-track_pullin``).

top_flush_held and top_flush_held_wdog fill a report ring of two with two
rejected entries and take no report, so the slots pile up behind pbd_out.
Every slot of group 0 has all its samples before the flush except the last,
so the model accepts GOOD or FLUSHED for the first nine and requires FLUSHED
for the last. Stages hand slots on in order, so a finished slot never follows
a flushed one, and the test checks that. The ring is released only once the
flush has ended. When the flush is still active at the bound, the test
records the error, releases the ring and waits for the end of the flush, so
that the rest of the run is still judged. The slots of group 1 are checked
GOOD only when the flush ended within the bound, because their windows begin
more than 5,334 samples (32,000 cycles) after the flush start. In ``make run-top_flush_held`` (seed 1) the flush ended 76 cycles after the
``CTRL.flush`` write, as seen by the testbench, which reads ``STATUS`` every
16 cycles.

top_rate_cap places each refused entry on air of its own, so that a design
that accepted it would report NOT_DETECTED there and still decode the
neighbour. Its pairs are found by the generator, which lengthens the burst
one symbol at a time until the cap passes, and which fails unless the
shorter entry passes every rule but the cap. The generator and the
reference model derive the cap independently, and the cross-check of the plan
requires them to agree on every entry.

top_freq_gate and top_timing_bounds send their bursts at 256 LSB RMS per
component, one sample every six cycles and 64 symbols apart, with noise
60 dB down between bursts, and the model judges every measurement of every
report. Superframe 1 runs coefficient set 0 and superframe 2 set 1. The
random bursts of top_freq_gate have 48 D^2 / P^3 above 15.5 dB, at most
20 dB and at least 6 dB below the Es/N0 sent, where a refinement skipped on
a low estimate of the preamble Es/N0 shows as an excess of ``freq``. With
P = 32 and 64 the preamble estimate alone has a standard deviation of one
to several steps there, against a bound of about two steps.

top_freq_p96 places every burst where the bound of ``freq`` counts the
postamble, at P = 96. Its first burst is 8PSK with N = 1,338 and A = 1,081
(one block of base graph 2 at Zc = 112), sent 5.217 symbols early at
0.01998 cycle per symbol and -42.4 ppm on set 0. The second is QPSK with
N = 1,413, the longest burst at P = 96 whose threshold is at most 20 dB
(99.9 as a ratio), and the third 8PSK with N = 1,408 (99.2) at 940.2 in
2^-16 on set 2. The random bursts have their threshold in the half decibel
below the 20 dB hold of the preamble estimate, where an estimate that falls
short of the hold skips the postamble. A skipped refinement leaves the
preamble estimate alone, whose standard deviation is 0.71 to 1.24 steps
there against a bound of 1.19 to 1.35 steps, so it shows only on the bursts
whose preamble error reaches two steps. Superframes 1, 2 and 3 run sets 0, 1
and 2, and the bursts are sent as in top_freq_gate. Besides the model, the
test computes every bound of section 4.5 with the helper of
top_bounds_sweep, checks that each burst lies in the regime where the bound
counts the postamble, and names each burst beyond a bound with the seed, the
value sent, the report and the bound.

top_bounds_sweep judges the estimates and not the decoder. A burst may end
GOOD or BAD, but it must be decoded with ``esn0_valid`` set, because the
bounds of section 4.5 apply to no other report. Superframe s + 1 runs
coefficient set s, and each set takes its 24 combinations of constellation,
preamble length and pilots in a random order of its own. Lengths are drawn
log-uniform from P + 112 to 4,096 symbols, and A is 0.3 to 0.6 of the coded
bits less 24, at most 4,000. Each offset is drawn uniformly over its range,
except that one burst in four has it within 3% of its limit. The bursts are
sent as in top_freq_gate, so the input level is not varied.

For every burst the test prints the error and the allowed error of each
field, and for each set the largest error as a fraction of its bound. It
also sorts the bursts by the refinement rule of ``freq`` into four regimes:
a threshold 48 D^2 / P^3 above 20 dB, an Es/N0 below the threshold, one
between the threshold and four times it, and one at which the bound counts
the postamble. The test computes these figures from section 4.5 for the
printout only, and the reference model judges every report. The rule shows
at the ports only through ``freq``, so a refinement skipped or wrongly taken
is found only where it moves ``freq`` past its bound.

In ``make run-top_bounds_sweep`` (seed 1) the simulation took 73 processor
seconds for 1,532,000 cycles. All 98 bursts decoded GOOD and every report
was within its bounds, the largest error being 0.80 of the ``drift`` bound.
The same run at seeds 2 to 60, with the binary and plusargs of ``make
run-top_bounds_sweep SEED=n``, sent 5,782 bursts, of which 35% fell in the
regime where the bound counts the postamble, 9% between the threshold and
that level, 6% below the threshold and 50% where the threshold lies above
20 dB. Seven runs found one report each beyond the bound that the model
checks. Two of them, seeds 33 and 54, were ``freq`` reports of bursts whose
threshold lay between 99 and 100 in linear terms, and both runs pass on the
current RTL, which holds the estimate of the gate at exactly 100. The other
five runs have not been repeated on it, and Known Issues, section 4, lists
them. Five 16APSK bursts at 12.1 to 13.5 dB without pilots decoded BAD,
which this test does not judge.

top_early_stop rests on a property of the layered decoder. When every
channel LLR has the right sign, the first iteration gives each punctured bit
its sign from the core layers, and no min-sum message can turn a right sign,
so the hard decisions after that iteration satisfy every check. The
generator confirms it for every code of the plan on the floating-point
receiver's decoder, with random LLR magnitudes, and stops otherwise. The
reference model accepts any count from 1 to the limit with early stop on,
so the test checks the count itself. The bursts after the first are sent at
20 dB and none has its refinement threshold between 15 and 20 dB, so that
the run judges the decoder rather than the estimates of pbd_estim at high
Es/N0.

In ``make run-top_freq_gate``, ``make run-top_timing_bounds`` and ``make
run-top_early_stop`` (seed 1) the simulations took 8, 20 and 5 seconds, for
137,000, 314,000 and 81,000 cycles. ``make run-top_freq_p96`` (seed 1) took
34 seconds for 526,000 cycles.

The top-level test below is planned and not yet written.

===================== =========================================================
Test                  Checks
===================== =========================================================
top_staging_crc       a payload staging bit flipped by force in the instance
===================== =========================================================

A flipped staging bit is exercised at unit level by out_unit, not in the
instance. A scrub write-back that meets a functional write to the same word is
exercised at every offset by common_ecc_ram. In the instance it cannot be
aimed at from the ports, so top_scrub_meet runs long enough under traffic that
meetings occur and counts them. It does not reach the sample buffer, whose
scrub pointer and write pointer meet about once in several million cycles at
8 Msym/s (an estimate from the two pointer rates, not a measurement).

3.3 Random reset regression
---------------------------

The regression runs two instances on one memory model (``+instances=2`` on the
top-level binary), with a plan drawn at a fixed seed per test. The plan is built so that
every MODCOD-to-MODCOD transition is reached with every outcome on each
instance. It walks a random Eulerian circuit of the directed multigraph whose
nodes are the eight MODCODs and whose edges are the 64 transitions, taken
once for each of the outcomes GOOD, BAD, NOT_DETECTED, REJECTED and DROPPED.
Each entry of the walk is made to give the outcome of the edge that leads to
it, as listed below.

============ ==============================================================
Outcome      Entry
============ ==============================================================
GOOD         burst at 15 to 18 dB
BAD          burst at 15 to 18 dB sent with one CRC24A bit inverted, so it
             decodes to a code word whose CRC fails
NOT_DETECTED noise alone
REJECTED     entry that starts inside the burst before it (OVERLAP) or whose
             window lies 40,000 samples behind that burst (LATE), posted
             directly behind it
DROPPED      burst with 4 to 39 samples skipped in its middle (GAP)
FLUSHED      burst of the flushed run
============ ==============================================================

A closed circuit over the 64 transitions with outcome FLUSHED is spliced into
the middle third of the walk, with 4,000 idle samples before it and 3,000
after it. While the write counter runs from 200 samples before the first
search window of that run to 100 samples past its last read span, the
testbench flushes the instance again and again, each flush written 220 to
520 cycles after the previous one ended, so every slot of the run is
abandoned at a different point. No flush is made
outside the run. Codes are kept short: base graph 2 with at most about 80
data symbols, and base graph 1 with A of 293 to 339 at a rate just above
0.67, with random preamble length and pilots. K' stays at or below 0.8 E.
About one slot in 17 is followed by an unsupported or parity-bad entry, which
lies outside the cross. Both channelizer models replay the same stream, each
at its own pace.

Each instance runs in episodes. An episode starts with a reset of 1 to 64
cycles, which also resets the instance's memory port and controller model,
then brings the instance up with a random iteration limit and early stop
setting and random backpressure (40 to 100% ready, up to 8 cycles latency).
During the episode the testbench posts the plan in order, one doorbell per
batch, with at most 12 descriptors outstanding. A slot is posted once its
window start is 800 to 8,000 samples ahead of the write counter and passed
over when it is closer. An overlap entry is posted only directly behind the
slot it overlaps, and a late entry only once its window is more than 15,836
samples behind the write counter. The episode ends after 60,000 to 300,000
cycles with the next reset, wherever the traffic stands. Descriptors fetched
before a reset get no report, and the entries among them whose windows are
still ahead are posted again in the next episode. After 1,050,000 cycles the
instances stop posting, every fetched descriptor must be reported within
150,000 cycles, and the model of each instance has checked every report. The
choices of each instance come from its own generator seeded by the test,
independent of ``SEED``.

The skips come about every 2,400 samples, so the skip floor is held for most
of the run, and a slot left behind it by a slow decode is dropped with GAP
instead of its planned outcome. A reset loses the transition into the first
report after it and the entries in flight. A single seed therefore leaves a
few bins of its walk unhit, and three seeds are run.

The seeds were run with the commands of ``make run-top_regress_1`` to
``make run-top_regress_3`` on a build without ``--coverage-line``, and all
three passed. Their instances went through 5 to 7 resets and 423 to 443
flushes each and wrote 359 to 391 reports, with 51 to 79 reports of each
outcome. A first run of seed 2, before the model held the skip floor, failed
on 14 slots that the instance dropped with GAP below a floor. Seeds 1 and 2
together hit 381 of 384 bins on each instance, and seed 3 hits each of the
six bins they missed, so the three seeds together hit all 384 bins of each
instance. The six bins are listed below, as transition, outcome and instance.

======================= ============ ========
Transition              Outcome      Instance
======================= ============ ========
QPSK-BG2 to 16APSK-BG1  REJECTED     0
16APSK-BG1 to BPSK-BG2  DROPPED      0
16APSK-BG2 to QPSK-BG2  REJECTED     0
BPSK-BG2 to BPSK-BG2    BAD          1
QPSK-BG2 to 8PSK-BG2    REJECTED     1
16APSK-BG2 to QPSK-BG1  GOOD         1
======================= ============ ========

Seed 3 alone hit 367 and 357 bins. The union was read from the databases of
the three runs, which were made at different times and not merged by
``make coverage``.

3.4 Multi-code-block bursts
---------------------------

The generator splits a payload into code blocks by the segmentation rules of
the Pawcatuck-BDM Interface Specification (base graph, C, K', known bits and
the E_r split) and calls py3gpp per block only, for CRC24B, LDPC encoding and
rate matching. py3gpp segments with the Kcb of TS 38.212 and moves to base
graph 1 above A = 3,824, so it is never given a whole payload. The CRC24A
of the payload and the CRC24B of every block are the bits that py3gpp's
``nrCRCEncode`` appends. The LDPC code word of a block comes from py3gpp's
encoding method (``_encode_thangaraj``) on py3gpp's base graph of the set
that holds Zc, and must pass the parity check of that base graph. With
``--check-py3gpp``, which the top-level tests pass and the target campaigns
and regression plans do not, the rate matching of every block is also
compared with ``nrRateMatchLDPC`` (8PSK excepted, as py3gpp has no Qm of 3),
and the code words of good bursts with ``nrLDPCEncode``. The generator only
counts the ``nrLDPCEncode`` disagreements in ``summary.txt``, because that
function takes the shift set from K instead of Zc. Plans of single-block
bursts give the same stream, payload and channel files as before the
extension. The testbench derives every block parameter again and must agree
with the generator.

gen_check is a test of the generator alone. It compares the derivation with
values worked by hand for B = 1,281, 1,392, 2,513 (both base graphs), 5,025
and 10,824 (K' = 1,227 with three known bits), the payload slot limit and a
K' above E_r. At every lifting size up to 128 of both base graphs, the
generator's parity check must give the result of py3gpp's own check on
py3gpp's code word of a random message, and must fail that code word with
one bit flipped. gen_check then sends multi-block bursts of every
constellation over an ideal channel, takes hard decisions from the noiseless
symbols, solves the punctured columns from the parity checks, and requires
CRC24B on every block and CRC24A on the payload. These CRCs are computed by
the generator's own bit-serial CRC, not by py3gpp, so they check
``nrCRCEncode`` independently. A burst with one block sent as random bits
must fail that block alone.

The reference model checks ``cb_last`` and ``cb_failed`` on every decoded
report, ``crc_ok`` and ``syndrome_ok`` against the failed-block count, and the
payload of every good report in the payload slot set by ``PAY_SLOT``. A burst
with one block sent as random bits must be BAD with ``cb_failed`` 1, run the
iteration limit, and still carry the bits of every other block in its
payload. A dropped or flushed multi-block burst may leave blocks already
written in its slot.

The tests are listed below. All run at 8 Msym/s with the 2,048-byte payload
slot.

================== ===============================================================
Test               Checks
================== ===============================================================
top_mcb_basic      every block count from 2 for every constellation and both base
                   graphs up to the largest that the rules allow in a
                   4,096-symbol burst (16APSK base graph 2 up to 9), known bits
                   and an uneven E_r split where the draw finds them, a block
                   boundary at a pilot block, every burst GOOD
top_mcb_fail       bursts with one block sent as random bits (the first, a
                   middle or the last block) among good bursts
top_mcb_flush      16APSK, N = 3,270, A = 2,490 (C = 3, Zc = 88, 42 layers) at 32
                   iterations without early stop, flushed and reset, each 2,500
                   samples after the burst ends, when one block decodes, one
                   waits and rate recovery waits for a buffer, and a 16APSK
                   burst of N = 4,096, A = 7,000 (C = 6) dropped for overflow
                   behind a held report ring, a second burst of that code
                   flushed behind the held ring 2,500 samples after it ends,
                   then a good burst after each
top_mcb_overload   40 back-to-back bursts of that code, some dropped for
                   overflow, at least three in four good among the bursts
                   reported after the first drop
top_mcb_drop       two bursts of that code behind a held report ring of two
                   entries, the second dropped for overflow while its block 0
                   waits in the decoder queue, then two good bursts three
                   slots apart
top_mcb_throughput 4,096-symbol bursts of every constellation and 16APSK bursts
                   with Zc = 72 (P = 32, pilots off, 7 to 42 layers),
                   back to back at 20 iterations without early stop, none
                   dropped, every one GOOD
================== ===============================================================

The draw of ``top_mcb_basic`` keeps K' / E_r at or below 0.85 on base graph 1
and 0.67 on base graph 2. The rules allow one block more on base graph 1 for
16APSK (C = 6) only above that rate, so this code is taken at the lowest rate
that N = 4,096 without pilots gives (0.87) and sent at 22 dB. Five 8PSK blocks
on base graph 1 need K' / E_r of 0.94 or more, which the rate cap refuses.

The split state is timed by the test, since the ports do not show where each
block is. 2,500 samples are 15,000 cycles, against about 10,000 for
estimation and rate recovery of two blocks and at least 6,300 for one job of
42 layers at 32 iterations. Behind a held report ring, pbd_out, the decoder
output and the decoder each keep one block and the decoder queue a fourth,
so the bursts dropped and flushed behind the held ring have six blocks,
enough to leave rate recovery waiting for a buffer. The Block split cover
point of section 5 records where the blocks actually were. In ``make
run-top_mcb_flush`` (seed 1) the flush behind the held ring ended 57 cycles
after the ``CTRL.flush`` write, as seen by the testbench, which reads
``STATUS`` every 16 cycles. Flushed items were then still queued for the
decoder (cover point ``flush_idle_with_queued`` of pbd_llr_store).

In ``top_mcb_drop`` two rejected entries fill the ring and the ring is held.
The blocks of the first burst back up behind pbd_out and keep one buffer in
the decoder. Block 0 of the second burst takes the other buffer and waits in
the decoder queue, and rate recovery waits for a buffer for block 1 until the
write counter reaches the window start of the second burst plus 16,384
samples. The ring is released 600 samples later. The test reads where the
blocks were at the drop from the job handshakes and fails unless a block of
the second burst was still queued. It then requires the overflow reason, which
the reference model checks against the write counter, exactly one drop event
in ``IRQ_STATUS.drop``, no payload word written for the dropped burst when
none of its blocks reached the decoder, counter 6 at 1, ``STATUS.idle`` after
the last report, and GOOD for the first burst and the two later ones. An
overload alone does not place a drop in the queue. In
``make run-top_mcb_overload`` (seed 1) every drop came with block 0 at
pbd_out, block 1 in the decoder and block 2 in rate recovery.

For the overload case the Pawcatuck-BDM Design Review counts 57 good bursts of
120 when a dropped slot's jobs still decode and 100 when they cost no decoder
time, so three in four separates the two.

The throughput campaign of section 4 (``top_target_throughput``) follows its
50 bursts of 1,000 symbols with the stream of ``top_mcb_throughput`` taken
once: the seven 4,096-symbol bursts and eight Zc = 72 bursts, among them
N = 1,786 with A = 1,260, all at 20 iterations without early stop.

4 Requirement targets
=====================

Each requirement target is measured by a campaign. The generator writes the
campaign's plan, the top-level test of the same name replays it through one
instance and prints one line per report, and a script computes the figure and
the verdict. A missing report or an unfinished run is a failure. The
implementation loss is judged against a floating-point receiver with the same
algorithms, run on the same recorded 12-bit samples.

Every campaign has a reduced form that runs in ``make test`` and a full form
with the requirement's burst counts that runs in ``make targets-full``. Only
a full form measures its target as the requirement states it. The reduced
forms use fewer bursts, and the detection form scales its false-alarm limit
with the number of noise-only slots. The targets are listed below.

================== ======================================== ================================== =================
Target             Requirement                              Make target (full form)            Status
================== ======================================== ================================== =================
Implementation     Es/N0 at 10% burst error rate within     ``make run-target_loss_qpsk_full`` both met before
loss               0.4 dB of the floating-point receiver,   ``make run-target_loss_apsk_full`` the interpolator
                   QPSK rate 1/3 and 16APSK rate 3/4,                                          change
                   1,000-symbol bursts, 1% carrier offset,
                   300 bursts per point, 0.2 dB steps
Detection          at most 1% missed bursts over 500 QPSK   ``make run-target_detect_full``    met on the
                   rate-1/5 bursts at that code's 10%                                          current RTL
                   error-rate point, at most 2 false alarms
                   in 2,000 noise-only slots
Throughput         back-to-back bursts of 1,000 symbols or  ``make run-target_throughput``     met on the
                   more at 8 Msym/s with 8-symbol guards                                       current RTL
                   and 20 iterations, none dropped for lack
                   of decoder time
Es/N0 accuracy     reported bias within 0.5 dB from 0 to    ``make run-target_esn0_full``      met before the
                   15 dB on 1,000-symbol bursts, judged at                                     interpolator
                   P = 64 and 128, P = 32 listed only                                          change
================== ======================================== ================================== =================

The Es/N0 campaign also runs at roll-offs 0.05, 0.1 and 0.2
(``make run-target_esn0_full_r005``, ``_r010`` and ``_r020``), and the 16APSK
loss campaign at roll-off 0.05 (``make run-target_loss_apsk_full_r005``), all
in ``make targets-full``. Their reduced forms at roll-off 0.05,
``make run-target_esn0_r005`` and ``make run-target_loss_apsk_r005``, run in
``make test``. The full forms have not been run on the current interpolator.

The implementation loss is also measured on a multi-block code, held to the
same 0.4 dB rule although no requirement names it. Its bursts are 4,096
symbols of 16APSK with 1% carrier offset, at the code rate of the 16APSK loss
code, and each carries five code blocks of base graph 1 (section 3.4). The
reduced form runs in ``make test`` with 12 bursts per point in 0.2 dB steps,
and the full form with 300 bursts per point in ``make targets-full``. Their
results are listed below.

================================== ================================================ =============
Make target                        Result                                           Status
================================== ================================================ =============
``make run-target_loss_mcb``       loss 0.43 dB (RTL at 11.95 dB, floating-point    not met at seed 1
                                   receiver at 11.52 dB)
``make run-target_loss_mcb_full``  loss -0.05 dB (RTL at 11.78 dB, floating-point   met at seed 1
                                   receiver at 11.83 dB)
================================== ================================================ =============

The full form ran at seed 1 on the RTL of commit ``da5bec2``, its seven
simulations two at a time on two cores, each of 1,216 to 1,352 processor
seconds after the faster decoder simulation of section 8.4. Stimulus
generation took about 45 minutes with the generator of that commit, and the
floating-point receiver step of the make target about 16 minutes. At every
point from 11.6 to 12.2 dB the RTL block error rate was at or below that of
the floating-point receiver.

The throughput campaign has one form, which is the full one and also runs in
``make test``. ``make float-<test>`` runs the floating-point receiver alone
on a campaign's stimulus. The figures and the runs behind each status are
given in the README and the Pawcatuck-BDM Known Issues.

5 Coverage model
================

The main cross is the MODCOD-to-MODCOD transition crossed with the burst
outcome, per instance. A MODCOD is the pair of modulation (four values) and
base graph (two values), so there are 64 transitions between consecutive
reports of one instance, each crossed with the six outcomes, 384 bins per
instance. The cross is a covergroup of the reference model, sampled on every
report whose descriptor has good parity and a supported code. A reset ends the
chain, so the first such report after a reset starts a new one. Verilator
shares the bins of a class covergroup among all objects of the class, so the
instance index is a coverpoint of the cross. ``make coverage`` reads the cross
from the merged coverage database for each instance, once over all tests and
once over the random reset regression alone, and prints it as a table of the
outcomes hit per transition.

The further cover points of the plan are listed below. The first eight are
covergroups of the reference model, sampled on reports and fetches. The Flush,
Reset and Report ring points are covergroups of a passive cover monitor per
instance, which follows the AXI4 ports, the register traffic and the reports
that the model has checked. ``make coverage`` lists every bin that no test
hit.

============================ ================================================ ==============
Cover point                  Bins                                             State
============================ ================================================ ==============
Reject reason                every reason code of a report                    collected
Preamble length              32, 64, 96, 128, each with pilots on and off,    collected
                             on decoded slots
Lifting size                 every size up to 128, both base graphs, on       collected
                             decoded slots
Pilot layout                 every value of the data-region length modulo     collected
                             64, on decoded slots with pilots
Collision                    empty, single, collision on contention slots     collected
Superframe change            pending set applied, bank copied unchanged       collected
                             (change held for a busy bank is not visible in
                             the model)
ECC                          corrected and uncorrectable flag in a report     collected
                             (per RAM is not visible at the ports)
Sample counter               wrap inside a slot, gap inside a read span       collected
Flush                        started by register or by a watchdog, crossed    collected
                             with the stage group that held a slot the flush
                             abandoned (detection, front end, rate recovery
                             and decoder), and with pbd_out while a write
                             burst is open
Reset                        read address waiting, inside a read burst,       collected
                             write address waiting, inside a write burst,
                             write response waiting, all idle
Report ring                  full, consumer index moved while full, next      collected
                             write burst within 16 cycles of that move
Code blocks                  block count 1 to 9 crossed with modulation and   collected
                             base graph, on decoded slots
Block split                  flush or drop of a multi-block slot crossed      collected
                             with where its blocks are (rate recovery,
                             decoder queue, decoder, pbd_out)
============================ ================================================ ==============

The cover monitor takes these points from what the ports show, as follows:

* A register flush starts at the write of ``CTRL.flush``. A watchdog flush
  shows only in register reads, so its start is taken at the first read of
  ``IRQ_STATUS`` with ``watchdog`` set, or failing that of
  ``STATUS.flush_active`` or ``flush_done``. Which watchdog expired is not
  visible, and the stage group of the abandoned slot stands for it.
* Every accepted slot that is outstanding at the flush start and whose search
  window has begun is placed by the write counter at that moment. It is in
  detection until its search window is written, in the front end until its
  whole read span is written, and in rate recovery or the decoder after that.
  The bin is hit when its report comes back FLUSHED. A write burst on
  ``m_axi`` that is open at the flush start hits the pbd_out bin
  (``writing``).
* A reset samples the AXI4 phases of the last cycle before ``rst_ni`` falls,
  each open phase once.
* The blocks of a multi-block slot are not visible at the ports, so the
  testbench follows the job handshakes inside pbd_top (context into
  pbd_rrec, block job into pbd_llr_store, into pbd_ldpc and into pbd_out),
  keyed by the user tag. A block is in rate recovery from the slot's context
  until it is pushed, queued until pbd_ldpc takes it, in the decoder until
  it is handed on, and at pbd_out from then until the slot's report. At the
  first cycle of ``flush.start`` every slot under way is sampled, and at a
  ``drop`` the slot whose sequence number it carries, each place holding at
  least one block once. These bins only record the state, and the tests
  check the reports.
* The ring is full when a read of ``RPT_PROD`` returns ``RING_SIZE`` more than
  the last ``RPT_CONS`` written. The exact cycle in which pbd_out checks for
  room is not visible at the ports, so the bin for a ring freed in the cycle
  of a check is approximated by the next write burst within 16 cycles of the
  consumer index write.

The cases that aim at the Block split bins are listed below, with the places
that the plan of each test sets out to reach.

================================== ======================== ================
Case                               Places aimed at          Test
================================== ======================== ================
Flush 2,500 samples after a        rate recovery, decoder   top_mcb_flush
three-block burst ends             queue, decoder
Overflow drop of a six-block       every place              top_mcb_flush
burst behind a held report ring
Flush of a six-block burst behind  every place              top_mcb_flush
a held report ring
Overflow drop of a three-block     rate recovery, decoder   top_mcb_drop
burst whose block 0 waits in the   queue
decoder queue behind a held burst
================================== ======================== ================

pbd_llr_store and pbd_rrec_rmw carry RTL cover properties (a push on a full
decoder queue, a push with a buffer in a flush start cycle, a flush with a
buffer queued or in the decoder, forwarding in the read-modify-write
pipeline). ``make coverage`` lists them with their hit counts from the
database.

The testbenches of detect_drop and estim_drop carry cover properties of a
drop that names the context on offer in the cycle of its take, with the
context offered first in that cycle or earlier (and for pbd_estim while the
stream of the slot before is owed), of a drop one cycle before the take that
the context carries as its reason, of a drop in the cycle after the take,
also in the cycle of its read request, and of a drop of another slot of the
same read tag in a take cycle. ``make coverage`` lists them by instance path
under their own heading.

``make coverage`` fails when a bin of a cover point, of the transition cross
(over all tests), an RTL cover property or a testbench cover property is not
hit, unless the bin is excluded below. It also fails when an excluded bin is
hit, because each exclusion states that the bin cannot occur. The transition
cross has no excluded bin.

The regression reaches the transition bins by chance, because its resets
and skip floor can turn a planned outcome into another one. The bin of
8PSK-BG1 to BPSK-BG1 with outcome REJECTED on instance 0 has been missed
this way, so ``top_reject`` sets it up directly with an 8PSK burst on base
graph 1 (N = 225, P = 64, A = 300, 18 dB) and a pi/2-BPSK entry on base
graph 1 (N = 500, P = 64, A = 300) that starts 100 samples before the end
of that burst and is rejected with reason OVERLAP. The coverage database of
``make run-top_reject`` (seed 1) alone counts the bin once, as read with
the parser of ``dv/scripts/coverage.py``.

The run of ``top_cover`` alone (the commands of ``make run-top_cover`` on a
build with ``--coverage-user`` and without ``--coverage-line``) hit all 62
lifting-size bins that are not excluded, all 64 pilot layouts and the FETCH
reject reason. It hit ``forward_from_write`` 41 times and
``forward_from_older`` 16 times. Its rate-recovery slots place the cursors 1
to 4 symbols apart for Qm of 2 and 4 at Zc = 6.

5.1 Excluded bins
-----------------

The bins that cannot occur under the code rules of section 6.1 of the
Pawcatuck-BDM Interface Specification are listed below. ``make coverage``
reads this table.

============ ======================================== =========================================
Cover point  Bins                                     Reason
============ ======================================== =========================================
Lifting size zc2_x_bg1 zc3_x_bg1 zc4_x_bg1 zc5_x_bg1  Base graph 1 is used only for A above
             zc6_x_bg1 zc7_x_bg1 zc8_x_bg1 zc9_x_bg1  292, so K' is at least 317 and
             zc10_x_bg1 zc11_x_bg1 zc12_x_bg1         22 Zc >= K' needs Zc of 15 or more
             zc13_x_bg1 zc14_x_bg1
Lifting size zc2_x_bg2 zc3_x_bg2 zc4_x_bg2            K' is at least 25 and Kb at most 6 for
                                                      K' up to 192, so Zc is at least 5
Code blocks  C3_x_BPSK_x_bg1 C4_x_BPSK_x_bg1          More blocks than a 4,096-symbol burst
             C5_x_BPSK_x_bg1 C6_x_BPSK_x_bg1          of the constellation can hold. Base
             C7_x_BPSK_x_bg1 C8_x_BPSK_x_bg1          graph 2 is kept only while
             C9_x_BPSK_x_bg1 C4_x_BPSK_x_bg2          100 A <= 67 G, and base graph 1 needs
             C5_x_BPSK_x_bg2 C6_x_BPSK_x_bg2          K' + 2 Zc no larger than E_0, so
             C7_x_BPSK_x_bg2 C8_x_BPSK_x_bg2          C is bounded by the G of the longest
             C9_x_BPSK_x_bg2 C4_x_QPSK_x_bg1          burst without pilots. These are the
             C5_x_QPSK_x_bg1 C6_x_QPSK_x_bg1          counts above that bound, worked with
             C7_x_QPSK_x_bg1 C8_x_QPSK_x_bg1          the generator's code parameters over
             C9_x_QPSK_x_bg1 C6_x_QPSK_x_bg2          every A
             C7_x_QPSK_x_bg2 C8_x_QPSK_x_bg2
             C9_x_QPSK_x_bg2 C5_x_8PSK_x_bg1
             C6_x_8PSK_x_bg1 C7_x_8PSK_x_bg1
             C8_x_8PSK_x_bg1 C9_x_8PSK_x_bg1
             C8_x_8PSK_x_bg2 C9_x_8PSK_x_bg2
             C7_x_APSK_x_bg1 C8_x_APSK_x_bg1
             C9_x_APSK_x_bg1
============ ======================================== =========================================

6 Sign-off targets
==================

The make targets are listed below with their state. CI runs ``make lint``,
``make test``, ``make coverage``, ``make elab``, ``make formal`` and
``make mutants``. ``make mutants-equiv`` runs outside CI, because its proofs
take about an hour of processor time.

============= ========================================================================== =========
Target        Checks                                                                     State
============= ========================================================================== =========
lint          Verilator -Wall and slang on the instance build, every waiver with a       exists
              reason
test          every unit and top-level test of sections 2 and 3, and the reduced         exists
              campaigns of section 4
elab          Yosys reads the whole design and finds no latch, combinational loop,       exists
              undriven or multiply driven net
mutants       one-line RTL faults drawn across the units, half in control logic, each    exists
              applied to a copy of the tree and run against the test that must catch
              it
mutants-equiv eqy proofs that the listed survivors are equivalent, and the controls      exists
              that show each kind of setup can refute a fault
coverage      90% of RTL lines and branches, every exclusion with a reason, and the      exists
              cover points of section 5
formal        SymbiYosys proofs at small sizes of context ordering and exactly-once      exists
              delivery, LLR buffer ownership, the slot queue and the flush progress
              bound, each property also run as concurrent SVA in Verilator (section 7)
synth         synthesis and slow-corner timing of the whole instance with SRAM macros,   not met
              or of one unit
pnr           one instance through the OpenROAD flow on IHP SG13G2, with a gate-level    started
              test of the synthesized netlist
============= ========================================================================== =========

``make pnr`` lays the instance out unit by unit, because the whole instance is
far above the size the flow routes in one run. Every unit has its own work
folder under ``build/pnr``. ``syn/pnr_check.sh`` reads the reports of each
unit and fails on a missing report or line, a flow error, an unrouted net, a
router DRC violation, negative setup or hold slack at the slow or fast corner,
a port without both a minimum and a maximum delay, or a register or SRAM
macro clocked at the fast corner earlier than the port bounds assume
(Pawcatuck-BDM Design Description, section 7.2). The gate-level tests
of the unit netlists and of the whole instance are described in section 6.2.
The units laid out and the results are listed in the README and the
Pawcatuck-BDM Known Issues.

The mutation script draws faults at a fixed seed from a fixed operator list
and keeps them in one table with the file, line, old text, new text and the
test that must catch each. ``make mutants`` runs them after ``make test``,
against passing tests only, and ``MUTANT_IDS`` limits a run to the rows
named. A mutant is killed when its test fails through its checks, an
assertion or its watchdog, and a build failure is not a kill. The faults are
in ``dv/mutants/mutants.tsv``. A row leaves the table only when its line is
gone or it does not build, and a later draw adds as many rows of the same
kinds.

The rows below changed after the first draw. Every other row keeps its text
and test, and only its line number or file followed edits of the RTL (row 6
moved from pbd_estim_solve to pbd_estim_rot when the solver was split).

========= ============================================== ======================= ===============
Rows      Change                                         State before the change Row added back
========= ============================================== ======================= ===============
8, 11, 27 left the table when pbd_detect was rebuilt on  killed by detect_unit   no
          shared correlation units and their lines were
          gone, and rows 31 to 33 were drawn in their
          place
10, 29    same operator on the same comparison, moved to killed by detect_unit   no
          the step names that replaced the bare numbers
          (``PH_LAST``, ``DIV_RANGE``)
14, 17    test changed from track_mods to track_ctx_hold survived track_mods     no
          and track_mute, which were written to kill
          them, with the fault and line unchanged
10        same operator on the same comparison, moved    killed by detect_unit   no
          again to the next ring phase (``phase_d``),
          which the lane units now read
50        same operator on the same comparison, moved to killed by rrec_mix      no
          the registered ready of the decoder queue
          (``job_ready_q`` from the next count)
========= ============================================== ======================= ===============

The state before each change is that of the last ``make mutants`` run that
held the row (commit ``0b58cae`` for rows 8, 10, 11, 27 and 29). No row that
survived has left the table or had its fault rewritten, so no row was added
back. Rows 14 and 17 still hold the faults that survived track_mods, and the
tests named in their rows kill them. Row 10 on ``phase_d`` is killed by
``detect_unit`` when that row is run alone. Rows 28, 47 and 50 are killed
by ``rrec_mix`` and row 43 survives it, as before, in a run of those four
rows alone on the RTL with the registered outputs of pbd_llr_store.

A survivor must be one of the kinds below, and ``make mutants`` fails on any
other survivor, on a mutant that does not build or leaves no result, on more
than two waivers or a waiver without a reason, and on a row listed as proved
that has no proof setup. Its last line gives the counts of each kind.

============ ================================================================
Kind         Listing
============ ================================================================
proved       ``dv/mutants/equivalent.tsv``, with a setup that
             ``make mutants-equiv`` proves
waived       ``dv/mutants/waivers.tsv``, at most two rows, each with a reason
open         ``dv/known_failures.txt`` as ``mutant_<id>``, with its reason in
             the Pawcatuck-BDM Known Issues
============ ================================================================

The survivors are listed below with their state.

===== ================ ======== ==================================================
Row   Unit             State    Evidence
===== ================ ======== ==================================================
7     pbd_rrec         waived   ``buf_idx`` of a context without a buffer is
                                never read (reason in the waiver list)
15    pbd_demap_core   proved   ``make mutants-equiv``
18    pbd_demap        waived   ``drain_q`` is set on both ways into ``ST_ABORT``
                                (reason in the waiver list)
19    pbd_track_loop   proved   ``make mutants-equiv``, rerun on the loop with
                                the acquisition gains
21    pbd_demap_core   proved   ``make mutants-equiv``
22    pbd_demap        proved   ``make mutants-equiv``
41    pbd_plan_code    proved   ``make mutants-equiv``
42    pbd_plan_code    proved   ``make mutants-equiv``
43    pbd_llr_store    proved   ``make mutants-equiv``, RAM wrapper as a black
                                box
===== ================ ======== ==================================================

Mutant 33 sets the reset value of ``load_q`` in pbd_estim_rot. Inside
pbd_estim the solver clear is asserted on the first edge after reset, so the
fault never reaches an output of pbd_estim. Its former eqy setup proved that
at the pbd_estim level, but failed on the current RTL at ``rot_d_q``,
``rot_m_q`` and ``rot_phase_q``, which have no reset and step once on that
edge. The estim_unit testbench now holds a second pbd_estim_rot with clear
and start tied low, which must issue no item and no done after its own
reset. The fault makes ``issue_q`` rise without a rotation, and the
``issue_when_running`` assertion of pbd_estim_rot stops the run, so mutant 33
is killed. The setup and its control c2 were removed with it.

Rows 40 to 51 were drawn on the lines that the multi-code-block feature
added or changed under ``rtl/``. ``dv/mutants/draw_changed.py`` runs the
draw of the mutation script, with its seed, operator list and kinds, on
those of its candidate lines that ``git diff 56b2671`` reports as added, and
numbers the new rows from 40. The draw was run with a count of 12, so six
rows are control faults and six are data faults. They fall in pbd_plan_code
(2), pbd_rrec (3), pbd_llr_store (3), pbd_ldpc (1), pbd_out (2) and
pbd_out_stage (1). The changed lines of pbd_ctrl, pbd_plan and
pbd_plan_check hold no operator of the list, so the PAY_SLOT register has no
row. Row 48 lies on the second line of an assertion in pbd_out, because the
draw skips only lines that begin with ``assert``. It was kept as drawn.

The table below gives the result of each new row. The first run used the
tests of commit ``967a52c``. After the extensions of ``rrec_mix`` and
``ldpc_sweep`` described below, rows 40, 43, 46 and 51 were run again
together with rows 3, 7 and 28 of the same tests. Rows 3 and 28 were still
killed and row 7 survived as waived. The other new rows were not run again.

==== ============== ======= ============ ===================================
Row  Unit           Kind    First run    Final state
==== ============== ======= ============ ===================================
40   pbd_rrec       control survived     killed by ``rrec_mix``
41   pbd_plan_code  data    survived     proved equivalent
42   pbd_plan_code  data    survived     proved equivalent
43   pbd_llr_store  data    survived     proved equivalent
44   pbd_out_stage  data    killed       killed
45   pbd_out        data    killed       killed
46   pbd_ldpc       data    survived     killed by ``ldpc_sweep``
47   pbd_llr_store  control killed       killed
48   pbd_out        control killed       killed
49   pbd_rrec       control killed       killed
50   pbd_llr_store  control killed       killed
51   pbd_rrec       control survived     killed by ``rrec_mix``
==== ============== ======= ============ ===================================

Mutant 40 keeps the intake of pbd_rrec ready while a cursor still holds an
unwritten segment. ``rrec_mix`` sent beats with gaps on slots whose cursors
never reached a row end together, so the intake never stalled. It now also
carries two slots at Qm = 4 on Zc of 5 and 6, on which the four cursors end
their rows on the same beats. Mutant 51 leaves the reason of a slot dropped
on ``drop_i`` at none, and ``rrec_mix`` had no such drop. It now drops a
three-block slot (slot 18) while its block 1 fills, as ``rrec_split_drop_fill``
does, and checks the dropped report of that slot. Mutant 46 makes pbd_ldpc
release a buffer for a flushed block job that holds none. The LLR store
hands every flushed or dropped block job over without a buffer, while
``ldpc_sweep`` sent none and ``ldpc_blocks`` and ``ldpc_drop`` send flushed
block jobs with their buffers. ``ldpc_sweep`` now ends with a three-block
burst whose blocks 1 and 2 come flushed and without a buffer, and its
testbench fails on the release of a buffer that it does not hold. The
expected LLR buffers and decoded bits of the new cases come from the
generators' models, and the expected dropped and flushed items from the
bookkeeping of each testbench.

Mutants 41 and 42 widen a size cast in pbd_plan_code by one bit. In row 41
the difference is cut to ``CB_W`` bits, whose value depends only on the low
bits of the operands, and in row 42 the constant 4,096 fits either width.
Both are proved equivalent by eqy on pbd_plan_code alone, and control 30,
which ``plan_unit`` kills, refutes the same setup.

Mutant 43 runs the drop-return loop of pbd_llr_store one entry past the
queue, so its extra pass reads ``entry_dropped[4]`` and ``queue_q[4]``. The
mutant passed ``rrec_mix`` before and after its extension, and Verilator
removes the extra pass when it compiles the mutant. The eqy setup reads
pbd_llr_store with the SECDED RAM wrapper ``pbd_ecc_ram_1r1w`` as a black
box, whose inputs must match in both trees, so the queue, the owner bits and
the port multiplexers are all in the proof and the LLR arrays are not. The
reader still elaborates the synthesis view of the wrapper, which
instantiates SG13G2 two-port SRAM macros, so the setup first reads their
Liberty views from ``PDK_ROOT`` as black boxes. Yosys reads both selects one
past the queue as unknown, so the condition of the extra pass is an unknown
constant, and the multiplexer optimization of ``prep`` drops the write that
it guards. An unknown ``if`` condition executes no branch in the language as
well, and the proof holds for that reading only. A tool that resolved the
unknown to 1 could return a buffer in any cycle. Control c3, a deliberate
test bug of ``dv/mutants/equiv/controls.tsv``, keeps the buffer of a dropped
queued job. ``rrec_split_drop_queued`` kills it, and the same setup refutes
it. The drawn faults of pbd_llr_store do not fit as the control. Rows 28
and 47 change only assertion logic, which the setup does not read, and row
50 inverts ``job_ready_o``, which is far from the drop-return loop.

Rows 52 to 63 were not drawn. They were chosen by hand on the early stop of
``pbd_ldpc_stop`` and on the two-cycle track of pbd_ldpc that keeps the ECC
flags of reads in flight when a decode is killed (Pawcatuck-BDM Design
Description, section 3.10), as the faults a reviewer of that logic would
look for first. Their kind follows the rule of the draw. The rows were
committed before they ran, each naming the test expected to catch it, and
they ran through the mutation script with two jobs. Rows 59, 60, 62 and 63
ran again after ``ldpc_stop_ecc`` was extended as described below. The table
below gives each fault and its result.

==== ============================================ ================= ================
Row  Fault                                        First run         Final state
==== ============================================ ================= ================
52   the read in the cycle of the stop replaces   killed by         killed by
     the snapshot of its column                   ``ldpc_stop``     ``ldpc_stop``
53   the read in the cycle of the kill replaces   killed by         killed by
     the snapshot of its column                   ``ldpc_stop``     ``ldpc_stop``
54   the snapshot is written to the next column   killed by         killed by
                                                  ``ldpc_stop``     ``ldpc_stop``
55   the layer check is inverted                  killed by         killed by
                                                  ``ldpc_stop``     ``ldpc_stop``
56   a stop is taken at the end of any layer      killed by         killed by
                                                  ``ldpc_stop``     ``ldpc_stop``
57   a failed layer is kept across iterations, so killed by         killed by
     a block stops late or never                  ``ldpc_stop``     ``ldpc_stop``
58   the payload after a stop is collected from   killed by         killed by
     the buffer                                   ``ldpc_stop``     ``ldpc_stop``
59   the payload after a stop keeps the lanes of  survived          killed by
     an uncorrectable collection read             ``ldpc_stop``     ``ldpc_stop_ecc``
60   a kill clears the in-flight track            killed by         killed by
                                                  ``ldpc_stop_ecc`` ``ldpc_stop_ecc``
61   ``syndrome_ok`` is cleared by a stop         killed by         killed by
                                                  ``ldpc_stop``     ``ldpc_stop``
62   the corrected flag is taken only from reads  survived          killed by
     that the pipeline still holds                ``ldpc_stop_ecc`` ``ldpc_stop_ecc``
63   the uncorrectable flag is taken only from    killed by         killed by
     reads that the pipeline still holds          ``ldpc_stop_ecc`` ``ldpc_stop_ecc``
==== ============================================ ================= ================

Mutant 59 survived because no test had an uncorrectable word at a collection
read. Mutant 62 survived because the only error in flight of
``ldpc_stop_ecc`` was uncorrectable, and the LLR store model flags a
corrected error only on the first read of a job. ``ldpc_stop_ecc`` now sends
the block of its first case again with a corrected error at the same read,
and twice with an uncorrectable word at the collection read of a payload
row, once after a stop and once after a decode that runs to its limit
without early stop. The store model picks the collection read as a read of
the row while pbd_ldpc is in its collection state. The expected payload and
CRC result come from the generator's model with the lanes of that word at
zero, and the expected iterations and syndrome result from the same model
without the error. The extended test passes on the unchanged design and
kills mutants 59 and 62, so row 59 was moved from ``ldpc_stop`` to
``ldpc_stop_ecc``.

Every row costs one build of the pbd_ldpc testbench without coverage and
one run of ``ldpc_stop`` or ``ldpc_stop_ecc``, which take about 1.1 and 0.3
processor seconds, so the build is nearly all of the cost. The twelve rows
ran in 162 s of wall time and 184 processor seconds through the mutation
script with two jobs under ``taskset -c 0-2``, on a machine shared with
other builds. The compiler cache already held the code of every mutant from
the runs before, so these figures are a lower bound of what the rows add to
``make mutants``. With the cache turned off the same run took 503 s of wall
time and 568 processor seconds. The cost in CI lies between the two,
because ``make mutants`` shares the cache of ``make test``, which holds the
unchanged code but not that of the mutants.

Mutants 52, 53 and 56 are killed through the assertion
``collected_rows_in_snapshot`` of ``pbd_ldpc_stop``, which requires every row
collected after a stop to come from the snapshot of the checked iteration.
``ldpc_stop`` was run again on the copies of these three mutants, built with
``--no-assert``. Mutant 56 still failed, on the item of the block whose next
iteration changes payload bits, but mutants 52 and 53 passed. In these two
the snapshot of one column takes the hard decisions of the iteration after
the checked one, and in the blocks of ``ldpc_stop`` that iteration changes
no payload bit of that column, so the payload checks of the testbench alone
do not see the fault. A block that kills the two mutants without the
assertion needs such a change in the column read at the stop or one cycle
later. The first two columns that layer 0 of base graph 2 reads in the ROM
order are 0 and 6. The generator's model was run on 40,000 blocks in the
form of the block of ``ldpc_stop`` whose next iteration changes payload bits
(base graph 2, Zc = 8, 18 layers, 1.0 and 1.5 dB, seeds 0 to 19,999 at
each). Of the 38,667 that stop, 5 change payload bits in the next
iteration, all in columns 2 and 4, so none was found for these two mutants.

``make mutants-equiv`` runs eqy on each survivor that has a setup in
``dv/mutants/equiv``. The gold tree is
a copy of ``rtl/`` and the gate tree the same copy with the mutant applied. A
proof passes only when eqy reports every partition equivalent, and the target
also fails when a row of ``dv/mutants/equivalent.tsv`` has no setup or a
setup is not listed there. Every kind of setup has a control, which runs the
same setup on a fault that a test kills, or on a deliberate test bug of
``dv/mutants/equiv/controls.tsv`` where no drawn fault fits. These test bugs
exist only as controls and never enter the RTL. A control passes only when
eqy reports a partition that is not equivalent, and its run stops there.

The last run of each setup is listed below. The ten older setups ran in one
``make mutants-equiv`` with 2 eqy jobs on the RTL of commit ``db56a1a``, on
a machine shared with a CI run. That run took 55 minutes. The setup of
mutant 43 and control c3 ran later through ``equiv.py`` with those two ids,
with 2 eqy jobs on four cores shared with other builds, on the RTL of
commit ``896bd7e``. That commit changed only the LLR buffer size in the
package, which none of the modules of the older setups uses. All times are
wall times under load.

pbd_plan_code (the rule on LLR rows) and pbd_llr_store (the flush idle)
changed after those runs, so mutants 41, 42 and 43 and controls 30 and c3
ran again through ``equiv.py`` with those ids and 4 eqy jobs on the RTL of
commit ``4f76f8d``. The three mutants were proved equivalent again, in 221,
213 and 1,670 processor seconds, and both controls were refuted, control 30
at ``kb_class_q`` and control c3 at ``drop_return``. The table keeps the
figures of the first runs. pbd_demap has since gained its flush wait
output (``flush_wait_o``), which leaves the lead and reciprocal logic of
mutant 22 unchanged. The setups of mutant 22 and control 24 read the whole
module and have not been run again on it.

pbd_llr_store has since registered all its outputs, and its buffers return
their checked rows unregistered. Mutant 43 and control c3 ran again through
``equiv.py`` with those ids and 2 eqy jobs on three cores shared with
layout flows, on that RTL. Mutant 43 was proved equivalent again in 43
minutes (5,556 processor seconds), and control c3 was refuted at
``drop_return`` in under 3 minutes.

=========== ================================ ================================
Setup       Proof                            Result
=========== ================================ ================================
mutant 15   pbd_demap_core                   equivalent, 268 partitions,
                                             8 minutes
mutant 19   pbd_track_loop                   equivalent, 356 partitions,
                                             6 minutes
mutant 21   pbd_demap_core                   equivalent, 268 partitions,
                                             4 minutes
mutant 22   pbd_demap, core black box        equivalent, 966 partitions,
                                             23 minutes
mutant 41   pbd_plan_code                    equivalent, 192 partitions,
                                             4 minutes
mutant 42   pbd_plan_code                    equivalent, 192 partitions,
                                             5 minutes
mutant 43   pbd_llr_store, RAM wrapper       equivalent, 805 partitions,
            black box                        46 minutes
control 17  pbd_track_est                    refuted at ``valid_q``, 3 minutes
control 24  pbd_demap, core black box        refuted at ``amp_nvar_q``,
                                             under 1 minute
control 30  pbd_plan_code                    refuted at ``kb_class_q``,
                                             2 minutes
control c1  pbd_demap_core                   refuted at ``acc_q``, under
                                             1 minute
control c3  pbd_llr_store, RAM wrapper       refuted at ``drop_return``,
            black box                        3 minutes
=========== ================================ ================================

Every partition is proved by k-induction of depth 5, and no partition is
merged. Mutant 19 still sits in the saturation of the gain stage of
pbd_track_loop, and the script takes the line nearest the recorded one that
holds the drawn text.

6.1 Code coverage
-----------------

Every simulation binary of ``make test`` is built with Verilator's
``--coverage-line`` and ``--coverage-user``, and each run writes its coverage
database when it finishes. ``dv/coverage.vlt`` turns line coverage off in the
testbench, so only code under ``rtl/`` is instrumented, while the covergroups
of the testbench still count. ``make coverage`` merges the databases of the
last ``make test`` with ``verilator_coverage``, writes annotated sources and a
list of every uncovered line and branch into ``build/coverage``, and fails if
either total is below 90%. A run that fails on a ``$fatal`` writes no
database, so a failing test adds nothing, and ``make coverage`` names it.
The random reset regression and ``top_cover`` end a failed run through
``$finish`` instead, so that the bins they reached are kept. A
passing test without a database fails the target.

Line and branch are counted as follows:

* A line is a source line of ``rtl/`` inside a block that Verilator
  instruments (a process body, an arm of an ``if``, a ``case`` item). It is
  covered when any of its blocks ran in any instance of any test.
* A branch is one arm of an ``if``, the implied ``else`` of an ``if`` without
  one included, or one item of a ``case``, ``default`` included. Verilator
  reports ``if`` arms as branch points and ``case`` items as line points, and
  both are counted here. Each is counted once per source position, summed
  over every instance and test. Conditional operators and expression terms
  are not counted, because Verilator instruments them only with
  ``--coverage-expr``.

Exclusions are listed in ``dv/coverage_exclude.tsv`` by file and source text,
each with its reason, and are repeated below. There are none at present, so
the table is empty.

============================ ==================================================
Excluded code                Reason
============================ ==================================================
(none)
============================ ==================================================

The totals measured by ``make coverage`` on a complete ``make test``, in
which every test passed, are given below.

======== ================= ======= =======
Metric   Covered           Share   Limit
======== ================= ======= =======
Line     8,136 of 8,494    95.8%   90%
Branch   5,281 of 5,475    96.5%   90%
======== ================= ======= =======

``make coverage`` also prints the cover points of section 5, the RTL and
testbench cover properties, each bin that was not hit by name, and the
transition cross of each instance. A bin that is not hit is listed and never
counted as hit. The target fails on either total below its limit and on every
bin that is neither hit nor excluded in section 5.1.

``make test`` always builds with coverage, and ``make coverage`` never
rebuilds. The choice rests on the measurements below, taken on a shared and
heavily loaded build machine, so the CPU times are rough.

=================================================== ============ ============
Single-instance testbench                           No line      RTL line
                                                    coverage     coverage
=================================================== ============ ============
Build (Verilator and C++, CPU seconds)              245          839
``top_e2e_qpsk`` run, both at once (CPU seconds)    33.8         33.0
=================================================== ============ ============

Line coverage adds no measurable simulation time but more than triples the
build time. Rebuilding in ``make coverage`` would still cost a whole second
pass of every simulation, so the coverage flags stay in ``make test``.
``make mutants`` builds 54 copies through the same rules, so it clears
``COVER_FLAGS`` and builds them without coverage.

6.2 Gate-level tests
--------------------

``make gate`` runs a short Icarus test on the routed netlist (``6_final.v``)
of each laid-out unit with the kit's cell models and ``-gno-specify``. A unit
without a routed netlist fails, and is never tested on its synthesized
netlist instead. ``dv/gate/gate.sh`` takes any other netlist as its fourth
argument, as ``make gate-top`` does. ``make gate`` covers every unit of
``PNR_UNITS`` and fails for a unit that has no testbench. Every test starts
from unknown state, applies reset, checks that every control output is known
from then on, and drives at least one transfer. The expected result is
computed in the testbench from the Pawcatuck-BDM Interface Specification, or,
at the ports inside the instance, from the formats of the Pawcatuck-BDM
Design Description. The testbenches are listed below.

============= ================================== ===================================================
Testbench     Transfer                           Expected result
============= ================================== ===================================================
pbd_ctrl      Register reads and a doorbell      ID and version values, the doorbell read back and
              write                              on ``desc_prod_o``
pbd_plan      One descriptor fetch of 2 beats    Fetch address, length and ID, and the context
                                                 rejected for parity
pbd_ingest    400 samples, then one detector     Counter, sample and flags of every beat
              read of 40 outputs
pbd_out       One report burst of 4 beats        Address, length, ID, ``wlast`` and a report
                                                 producer index of 1
pbd_detect    One search window (P = 32) with a  L(h) of section 7.2 of the specification, so a
              noise-free preamble at a carrier   single burst at timing 0, peak and second peak
              phase of 30 degrees                within 16 of their Q0.16 values, frequency
                                                 within 2
pbd_estim     Two contexts flagged NOT_DETECTED  Both passed on unchanged and in order, with no
              and GAP                            read request and no data beat
pbd_mf        One read of 33 outputs over an     The convolution with the 33 symmetric taps,
              impulse (I 2047, Q -2048), with    rounded half up and saturated, exactly, which
              set 2 selected of four different   repeats the stored taps. Counter, tag and last
              coefficient sets                   flag of every output
pbd_track     One noise-free QPSK burst of 64    Every data symbol at 4,096 per unit-energy point
              symbols (P = 32, pilots off) at a  within 2% (82), ``amp`` of 4,096, ``nvar`` of at
              gain of 5,000 and a phase of 30    most 16, no unique-word error and ``esn0_valid``
              degrees
pbd_demap     A QPSK slot at a noise variance    Max-log LLRs over the constellation tables of
              of 0.5 and a 16APSK slot at 1.0,   section 5.4 of the specification, at 0.25 nat per
              each symbol a noise-free point of  LSB, within 1 LSB plus 2%
              its label
pbd_rrec      One 16APSK slot of 65 symbols      The LLR buffer of section 6.4 of the specification,
              (A = 6, Zc = 5, E = 260, so 30     every position of all 52 rows exactly, the block
              bits repeat), LLRs of -31 to 31    job with its buffer, then the slot-end item
pbd_llr_store Four rows written on the rate-     Rows read back exactly on both ports two cycles
              recovery side and one read back    after the read, a cleared row known and without
              there, a block job pushed and      ECC flags, both buffers shown taken until the RAM
              popped, the rows and a cleared row clears end, and the owner bits, ``idle_o`` and
              read on the decoder side, then a   ``flush_idle_o`` of section 3.9 of the design
              release                            description from reset on and after each step
pbd_ldpc      Two noiseless blocks of base graph Iteration counts, syndrome and CRC flags and
              2 (A = 6, K' = 30, Zc = 5, E = 40, payload words from the layered min-sum model of
              four layers), one at an iteration  the unit test and from py3gpp, one release per
              limit of 1 with early stop and one buffer, and each slot end passed on unchanged
              at 3 without, each in its own
              buffer and epoch and followed by
              its slot end
============= ================================== ===================================================

The tolerances cover the arithmetic that replaces the exact formula in the
design: the CORDIC magnitude of pbd_detect, the logarithm tables of the gain
in pbd_track and the reciprocal table of pbd_demap, whose unit test uses the
same tolerance. The known symbols of pbd_track and pbd_detect are generated
in the testbench from the PRBS9 of the specification and checked against its
hex tables. The test of pbd_estim passes flagged contexts only, so none of
its estimation datapath carries a transfer.

The testbenches of pbd_rrec and pbd_ldpc read their stimulus and expected
values from a Python script beside them (``dv/gate/gen_gate_rrec.py`` and
``dv/gate/gen_gate_ldpc.py``). ``dv/gate/gate.sh`` runs the script of a unit
into its output folder before the simulation, and a failing script fails the
test. Both take the code parameters of section 6.1 of the specification from
``dv/scripts/code_params.py`` and lay out the LLR buffer by the bit selection,
bit interleaving and combining rules of section 6.4. The pbd_ldpc script codes
the block with py3gpp and takes the iteration count and the syndrome flag from
the bit-true min-sum model of the decoder unit test, which must also return
the code word, and checks CRC24A with py3gpp. The first block runs at an
iteration limit of 1 with early stop on, where the decode ends by the limit,
because an iteration is checked for early stop while the next one reads.
The second block runs its limit of three iterations without early stop, so
its check messages are read back from the check RAMs. The early-stop
decision itself is not exercised at the gate level. The
pbd_llr_store testbench computes its rows itself. The LLR store models of the
pbd_rrec and pbd_ldpc testbenches answer a read two cycles after it and
return an unknown word for a read of the row written in the same cycle,
which the SRAM macros leave undefined. The model of pbd_rrec starts with
every row unknown.

The results below were taken on synthesized netlists of the RTL of commit
``896bd7e``, because no routed netlist of that commit existed yet. The
netlists of pbd_demap and pbd_ingest come from the synthesis step of their
layout flows (``1_2_yosys.v``), and those of pbd_mf, pbd_track, pbd_detect
and pbd_estim from ``make synth TOP=<unit>``, because those units were not
in a layout. Each ran through ``dv/gate/gate.sh`` with the netlist named. No
routed netlist has been tested with these testbenches. The testbenches of
pbd_mf, pbd_track, pbd_detect and pbd_estim were also run on the RTL in
Verilator, which is two-state, and all four passed there.

=========== ====================== ======= ======================================
Testbench   Netlist                Cycles  Result
=========== ====================== ======= ======================================
pbd_demap   ``1_2_yosys.v``        165     passed, 72 LLRs, worst error 0.45 LSB
pbd_ingest  ``1_2_yosys.v``        8,699   passed
pbd_mf      ``make synth``         150     passed, 33 outputs exact
pbd_track   ``make synth``         253     passed, worst symbol error 18.8
pbd_detect  ``make synth``         1,130   passed (commit ``2d07304``)
pbd_estim   ``make synth``         56      passed
=========== ====================== ======= ======================================

The layouts of pbd_demap and pbd_ingest on commit ``896bd7e`` then reached
their end, and ``dv/gate/gate.sh``, the step that ``make gate`` runs for
each unit, passed on both routed netlists (``6_final.v``) in 165 and 8,699
cycles. The pbd_ingest layout fails its hold check
(Pawcatuck-BDM Design Description, section 7.8), so its gate result is for
information only.

On the netlist of commit ``896bd7e`` the pbd_detect test failed at cycle 356
with ``stat_o.progress`` unknown. The division step counter of
pbd_detect_peak had no reset, and its synthesized next-state logic kept the
unknown value in a four-state simulation. The counter is now reset and held
at its first step while the divider is idle, ``make run-detect_unit`` passes,
and the test passed on the netlist of ``make synth TOP=pbd_detect`` of commit
``2d07304``. The layouts of pbd_ctrl and pbd_out of commit ``6b6bcd9``
then reached their end, and ``dv/gate/gate.sh`` passed on both routed
netlists in 32 and 46 cycles. The earlier result of pbd_plan (section 7.4
of the Pawcatuck-BDM Design Description) was taken on commit ``c8a1b74`` and
has not been repeated.

pbd_rrec, pbd_llr_store and pbd_ldpc have no layout yet, so their
testbenches were run on the netlists of ``make synth TOP=<unit>`` from the RTL
of commit ``6b6bcd9``, each through ``dv/gate/gate.sh`` with the netlist
named. The machine was shared with two layout flows and other builds, at a
load average of about 15 on eight cores, and the wall times are given under
that load. The results are listed below.

============= ======= ======= ============ ============ =========================
Testbench     Cells   Cycles  Compile      Run          Result
============= ======= ======= ============ ============ =========================
pbd_rrec      54,985  228     17 s         35 s         passed, 260 positions
                                                        exact
pbd_llr_store 42,663  91      11 s         16 s         passed, 6 rows read back
pbd_ldpc      201,162 665     45 s         112 s        passed, 2 blocks
============= ======= ======= ============ ============ =========================

The pbd_ldpc compile takes 2.0 GB, and its run stays well inside the limit
of 600 s that ``dv/gate/gate.sh`` sets on ``vvp``. The three testbenches were also run on the RTL in Verilator,
each in the same number of cycles as on its netlist. The run of pbd_ldpc has
the design's assertions off. Verilator turns the unknown reset of the first
three cycles into a random value, and with the reset high there the
assertion ``scrub_write_clean`` of the shift table fired at the first clock
edge, before any reset. Each testbench was also checked to fail on one
changed expected value.

``make gate-top`` checks the netlist of the whole instance that ``make synth``
left in ``build/synth/pbd_top`` (``GATE_NETLIST`` names another one). It is
not part of CI, because it needs that netlist first::

   make synth
   make gate-top

The target runs the two simulations below, one after the other, and fails
when either fails, cannot be built, or reaches its cycle, memory or
wall-clock limit.

============== ================================= ==========================================
Run            Simulator and models              Checks
============== ================================= ==========================================
pbd_top        Icarus with the kit's cell and    ``rst_ni`` unknown for 3 cycles and low for
               SRAM models and ``-gno-specify``  5, with every valid, ready, response and
                                                 interrupt output low while it is low and
                                                 known at every falling edge after the
                                                 release. The ID, address, length and
                                                 strobe fields of the AXI4 channels must be
                                                 known while their valid is asserted. The ID
                                                 register is read from the first cycle
                                                 after the release, then the version
                                                 register and ``STATUS``. One sample is
                                                 offered from the release on. While
                                                 ``init_done`` reads 0, no sample may have
                                                 been accepted and no AXI4 request issued. A
                                                 doorbell write is read back, and
                                                 ``STATUS`` is checked again 200 cycles
                                                 later. In the first cycle in which
                                                 ``s_axis_tready_o`` is high, after the RAM
                                                 clears, the sample must be accepted, and a
                                                 ``STATUS`` read presented in that cycle
                                                 must be accepted and return 0x00000005.
                                                 Eight cycles later ``SAMPLE_CNT_LO`` and
                                                 ``SAMPLE_CNT_HI`` must give the sample's
                                                 counter plus one and the gap counter
                                                 zero. The cycle limit is 12,000.
top_wrap       Verilator with the standard       ``top_wrap`` of section 3.2 with the
               cells written out as logic and    top-level testbench, memory model and
               the kit's SRAM models in their    reference model, from random initial
               ``FUNCTIONAL`` form               state, at a limit of 200,000 cycles
============== ================================= ==========================================

The Icarus run waits for the RAM clears, because an unknown value that
appears only when they finish would otherwise go unseen, and the Verilator
run is two-state. The specification gives no cycle count for the clears. The
two banks of the sample buffer clear 8,192 words each and finish last, at
cycle 8,202 of the testbench in an RTL simulation in Verilator, so the cycle
limit of 12,000 leaves about half as much again. The specification gives no
delay from an accepted sample to the write counter either, and the test
allows eight cycles.

``top_wrap`` is the default test because it decodes five bursts in fewer than half the cycles of
``top_e2e_qpsk``. ``GATE_TEST`` and ``GATE_CYCLES`` select another top-level
test that injects nothing, for example ``GATE_TEST=e2e_qpsk
GATE_CYCLES=1500000``.

Verilator reads no UDP, so ``dv/gate/cells.py`` rewrites every standard cell
of the netlist as an assignment or a flip-flop process, taken from the pin
functions and flip-flop groups of the kit's typical Liberty file, into the
build folder. That netlist is two-state, so unknown values are checked by the
Icarus run alone. Error injection reaches RAM arrays by their RTL names,
which the netlist does not keep. ``dv/gate/gate_inject.sv`` takes the place
of the injection module and fails any test that asks for an injection.

Icarus needs close to 8 GB to compile the whole instance, so the two runs
never overlap, and ``GATE_MEM_KB`` limits the address space of the Icarus run
(10,000,000 kB in ``make gate-top``). The C++ of the netlist is compiled at
-O0 in four jobs (``GATE_JOBS``), because -O1 took about four times as long
to compile on the whole instance for a run that is shorter by less than that.
Every step has a wall-clock limit, listed below. The limits only guard against a stalled host,
and reaching one fails the target.

======================================= ========= =====================================
Step                                    Limit     Setting
======================================= ========= =====================================
Icarus compile and reset test together  5,400 s   ``GATE_RESET_TIMEOUT`` plus 900 s
Icarus reset test (``vvp``)             4,500 s   ``GATE_RESET_TIMEOUT``
Stimulus generation, cell rewrite       600 s     ``GATE_STEP_TIMEOUT``, each
Verilator, C++ compile                  3,600 s   ``GATE_BUILD_TIMEOUT``, each
Test run                                5,400 s   ``GATE_RUN_TIMEOUT``
======================================= ========= =====================================

The reset test to the end of the RAM clears was run alone, through
``dv/gate/gate.sh`` with the limits of ``make gate-top``, on the netlist of
``make synth`` from the RTL of commit ``896bd7e`` (596,386 cells, 86,813
flip-flops, 202 SRAM macros). Yosys took 3,142 s for that netlist, and the
timing step that follows it was stopped unfinished. The machine was shared
with two layout flows and other builds, at a load average of about 17 on
eight cores. The results are given below.

======================================= ========== ============ ===============================
Step                                    Wall time  Peak memory  Result
======================================= ========== ============ ===============================
Icarus compile (``iverilog``)           170 s      6.1 GB       built
Icarus reset test (``vvp``)             2,093 s    2.3 GB       passed, 8,220 cycles
======================================= ========== ============ ===============================

``s_axis_tready_o`` rose at cycle 8,202. In that cycle the sample and the
``STATUS`` read were both accepted, and the read returned 0x00000005. The
write counter then read the sample's counter plus one and the gap counter
zero. Every control output was low in reset and known at every falling edge
from the release to the end. The run took about 3.9 cycles a second, so the
limit of 4,500 s for ``vvp`` is a little over twice the time measured.
``top_wrap`` was not run on this netlist.

The figures below were measured earlier by one ``make gate-top`` on the
netlist of ``make synth`` from the RTL of commit ``c8a1b74`` (608,783 cells, 95,642
flip-flops, 202 SRAM macros). The machine was shared with two layout flows
and other builds, at a load average of about 17 on eight cores. Times are
wall-clock times under that load.

======================================= ========== ============ ===============================
Step                                    Wall time  Peak memory  Result
======================================= ========== ============ ===============================
Icarus compile (``iverilog``)           80 s       6.2 GB       built
Icarus reset test (``vvp``)             97 s       2.3 GB       passed, 224 cycles
Stimulus generation                     2 s        43 MB        five slots
Cell rewrite (``cells.py``)             21 s       0.19 GB      608,581 cells, 29 types
Verilator                               670 s      4.8 GB       built
C++ compile, -O0, 4 jobs                683 s      1.7 GB       built
``top_wrap`` run                        503 s      45 MB        passed, 5 reports
``make gate-top`` as a whole            2,057 s    6.2 GB       passed
======================================= ========== ============ ===============================

In the reset test every control output was low while ``rst_ni`` was low and
known at every falling edge from the release to the end at cycle 224, which
that version of the test reached before the RAM clears ended. In
``top_wrap`` the reference model checked all five reports and payloads
across the sample-counter wrap without an error.

The first run of ``make gate-top``, on the netlist of the released RTL
(805,756 cells), took 3,703 s under a load near 30 and failed in the reset
test, because pbd_out drove ``m_axi_bready_o`` high in reset. Every other
check of that run passed, ``top_wrap`` included. The ready now comes from a
register that reset clears.

7 Formal proofs
===============
``make formal`` runs the SymbiYosys proofs in ``dv/formal``, one unit per
proof, at small sizes. Each harness numbers what enters the unit (contexts,
words or buffer handovers), constrains the neighbours no further than the
interface specification does, and states every property as an immediate
assertion, because the formal flow does not read implications or sequences.
Every property is also written as a concurrent assertion in the unit, or for
the link rule in ``dv/formal/pbd_link_check.sv``, which is bound into
pbd_demap. The assertions in the units run in every simulation that contains
the unit, and the link checker runs in the demap unit tests. A proof
passes only when every one of its tasks reports PASS. A failed, undecided or
cut proof, a missing tool or an elaboration error fails the target, and each
proof is cut after 30 minutes.

The proofs took about 120 s of processor time in all, and ``make -j2 formal``
took 169 s of wall time on a shared machine, before the held task of the
llr_store proof added about 220 s of processor time.

Every proof is unbounded and holds for every reachable state. The out and
link proofs close by k-induction because their harnesses add induction
lemmas, assertions named ``l_*`` that tie each harness counter to the state of
the unit (the producer index, the writer's burst, the length FIFO and the
beats held in the W queue for pbd_out, and the state, the held context, the
symbols in the core, the core's tag FIFO and the output FIFO for pbd_demap).
Each symbol in the core has a position that moves by one per cycle, and the
lemma on them requires one tag per symbol and positions at least four apart.
The lemmas read the state codes and the FIFO depths of the RTL through local
parameters of the harness, which must be kept in step with the RTL by hand.
They are proof aids and have no concurrent twin. The link harness counts open
contexts in five bits, because eight FIFO words and four core tags can each
hold the last beat of a different context.

The llr_store proof closes by k-induction at depth 3 with lemmas that read the
queue entries, the head and the count of pbd_llr_store and the decoder's hold
bits. They state that the queue holds a run of the pushed items in push
order, with its head the next item the decoder side expects and its tail the
last item pushed, that each queued or decoded buffer is the one in the holder
model, that the flags of each entry are consistent, that a pending drop
has marked its slot's queued block jobs and is still open or has its slot-end
item queued, and that the offered job, the ready and the owner output are the
registered copies of the queue head, the room and the owner bits. The holder
model hands the buffer of a block job popped in the drop cycle of its slot to
the decoder, and takes it back on a release in that same cycle.

pbd_rrec builds its push a cycle ahead, so the harness lets rate recovery
push a block job with its buffer in a flush start cycle, as in the drop
cycle of its slot. Every block job pushed in a later cycle of the flush, or
after its slot was abandoned, must already be marked flushed. The holder
model leaves the buffer of a job pushed in a flush start cycle with rate
recovery, and ``p_start_push`` requires the job to be the queue tail in the
next cycle, flushed and without its buffer.

The cover task reaches a push with a buffer in a flush start cycle at step
4 of its trace, a pop in the cycle of a drop and of a flush start, with a
release in the cycle of the pop, at step 5, and every split state with a
flush and a drop by step 7. ``make formal-llr_store`` took 197 s of wall
time for its three tasks on three cores of a shared machine.

The held task of the llr_store proof puts the flush sequencer of pbd_ctrl in
the loop and holds pbd_out for ever. The sequencer drives the store's flush,
and its idle input is the store's ``flush_idle_o`` together with a free
input for the rest of the instance. From a free cycle on the decoder takes no
job, as when pbd_out no longer takes the decoder's output. The task proves by
k-induction at depth 4, unbounded, that the store is flush-idle from the cycle
after each flush start to the flush end and that the flush ends within
32,000 cycles of its start when the rest of the instance is idle from 31,999
cycles on. The held queue therefore adds nothing to the flush time. In
``make formal`` the task took 218 s of processor time and 553 s of wall time
on a shared machine, beside the other two tasks. A bounded check of 12 steps of the same task, run once by hand on a
copy of the RTL with the earlier flush end, which waited for an empty
decoder queue, fails ``p_store_idle`` at step 4.

Negative checks were run once by hand on copies of the RTL, and each of these
faults fails its proof: a FIFO read pointer that does not wrap at depth 3, a
registered FIFO head that takes the stored word instead of the incoming one
when one word is popped and one pushed (``p_order`` of fifo_depth3_reg at
step 6 and of fifo_depth5_reg at step 4), a slot queue head that is offered while empty, an LLR release without a held
buffer, a flush that leaves the decoder's hold bits, a flush end that waits
for requests to stop, a producer index of pbd_out that steps by two, a report
address of pbd_out off its ring slot, and an abort end beat of pbd_demap
without its last flag. The last three fail in the induction step, on the
lemmas and on ``p_index`` for the producer index. The two LLR store faults
were run on the earlier harness with a two-entry queue. On the present
harness, a drop that leaves a queued buffer with the decoder fails
``p_owner0`` and a drop that leaves the head job unmarked fails
``p_drop_marks``, each in a bounded check of 14 steps, and both fail the
induction step of the proof. A store that does not mark a block job pushed
in a flush start cycle fails ``p_start_push``, ``p_job_queued``,
``p_flush_jobs``, ``l_queued1`` and ``l_once`` at step 5 of a bounded check
of 10 steps, and fails the induction step of the proof.

The proofs are listed below.

================= ========================= ============== ======================================
Proof             Unit and size             Engine, depth  Properties
================= ========================= ============== ======================================
fifo_depth3,      pbd_fifo, depth 3 and 4,  abc pdr,       words leave in push order, each once,
fifo_depth4       8-bit words               unbounded      also across a clear; count, ready and
                                                           valid agree with pushes less pops
fifo_depth3_reg,  pbd_fifo, ``REG_OUT``     abc pdr,       the properties of fifo_depth3,
fifo_depth5_reg   set, depth 3 and 5,       unbounded      with the registered head
                  8-bit words
plan_queue        pbd_plan_queue, depth 4   abc pdr,       contexts leave in the order of their
                  (16 in the instance)      unbounded      sequence numbers, each once and only
                                                           after their check; the count equals
                                                           descriptors fetched less contexts
                                                           issued, drops and flushes included
llr_store         pbd_llr_store, both       smtbmc         each owner bit matches a holder model
                  buffers and the           k-induction,   (rate recovery, decoder queue,
                  four-entry queue, slots   depth 3,       decoder) that a drop of a queued
                  of one to three blocks    unbounded      job's slot returns to rate recovery;
                                                           a queued job names a queued buffer; a
                                                           release of a buffer the decoder does
                                                           not hold has no effect; the cycle
                                                           after a flush starts both buffers
                                                           belong to rate recovery and no job
                                                           carries a buffer; idle only with both
                                                           buffers in rate recovery; items leave
                                                           in push order, each once, slot-end
                                                           items in sequence order and block
                                                           indices in order within a slot; no
                                                           slot-end item or flushed job holds a
                                                           buffer; a block job of a dropped slot
                                                           leaves flushed from the cycle after
                                                           the drop; a block job pushed in a
                                                           flush start cycle is queued flushed
                                                           and without its buffer
llr_store         the same                  smtbmc cover,  a flush and a drop reached in each
cover                                       depth 24       split state at C of 2 and 3 (block 0
                                                           decoding with block 1 filling, block 0
                                                           queued behind the previous slot,
                                                           block 0 decoding with block 1 queued
                                                           and rate recovery waiting), a
                                                           flush with a slot of C = 2 decoding
                                                           block 0 with the rest queued, and a
                                                           push with a buffer in a flush start
                                                           cycle
llr_store         pbd_llr_store and the     smtbmc         with the decoder taking no job from a
held              flush sequencer of        k-induction,   free cycle on, the store is
                  pbd_ctrl_wdog, pbd_out    depth 4,       flush-idle from the cycle after the
                  held for ever             unbounded      flush start, and the flush ends within
                                                           32,000 cycles when the rest of the
                                                           instance is idle from 31,999 cycles
                                                           after its start
flush             pbd_ctrl_wdog (flush      smtbmc         a flush is active for at most 32,000
                  sequencer, watchdogs)     k-induction,   cycles when every stage is idle from
                                            depth 4,       31,999 cycles after its start; start
                                            unbounded      and done pulses
out               pbd_out, ring of 4        smtbmc         the producer index equals slot ends
                  entries, blocks of one    k-induction,   taken less the one in progress; one
                  word, any sequence of     depth 3,       report burst per slot end, at its ring
                  block items and slot ends unbounded      slot, in order; report word 0 carries
                                                           the slot end's tag; the report event
link              pbd_demap as the          smtbmc         contexts leave in arrival order, each
                  representative stage      k-induction,   once; an output beat is offered only
                                            depth 3,       after its data context was handed
                                            unbounded      over; a stage that is not busy has
                                                           sent exactly one last beat for every
                                                           data context it handed over; a stage
                                                           with ``flush_wait_o`` 1 is busy in a
                                                           flush in ``ST_IDLE`` or ``ST_ABORT``,
                                                           takes no symbol, offers a data
                                                           context only in ``ST_ABORT`` and owes
                                                           no beat but that context's end beat
================= ========================= ============== ======================================

The harnesses assume the following of the neighbours:

* plan_queue: the fetch writes only into a free entry, and the check finishes
  only a waiting entry and numbers entries consecutively (checked in
  simulation by ``a_check_numbered``).
* llr_store: rate recovery hands over only a buffer that it owns, under the
  same index in the job and its context. It pushes, per slot, block jobs from
  block 0 up and then one slot-end item, numbers slots consecutively, gives
  each slot one to three blocks, and pushes only flushed block jobs without a
  buffer once a flush or a drop of the slot has been seen. Drops, decoder
  releases and all buffer accesses are free. The RAM wrapper is replaced by a
  stand-in without storage whose read data are free values. In the held task
  the flush comes from the sequencer, whose requests are free, and the
  decoder's ready is low for ever from a free cycle on.
* flush: stage activity, watchdog limits and flush requests are free. The
  bound of 31,999 cycles on the stages is the specification's flush bound less
  the cycle the sequencer needs to see them idle.
* out: the ring configuration is static with the 512-byte payload slot,
  software moves the consumer index forward and never past the producer
  index, a write response follows the last beat of its burst, and payload
  words are zero. Every item carries the tag of the next slot end, taken
  modulo 8. Blocks are of one word (K' of at most 64 with no known bits), and
  whether a block is decoded, how many blocks precede a slot end and
  ``cb_last`` of 0 or 1 are free.
* link: the upstream link obeys the same rule, a drop ends its slot on the
  last beat, and a flush starts with its active flag. Symbols, bank settings
  and every other context field are free.

The concurrent twins of the properties are listed below.

============ ============================ ================================================
Proof        Where                        Assertions
============ ============================ ================================================
fifo         pbd_fifo                     ``a_order``, ``a_count``
plan_queue   pbd_plan_queue               ``a_check_numbered``, ``a_issue_order``,
                                          ``a_issue_after_check``, ``a_count_matches``,
                                          ``a_check_pending``
llr_store    pbd_llr_store                ``buf0_owner_matches``, ``buf1_owner_matches``,
                                          ``buf0_single_holder``, ``buf1_single_holder``,
                                          ``release_only_held``, ``flush_returns_both``,
                                          ``flush_clears_queue``, ``flush_job_unbuffered``,
                                          ``idle_owned_by_rrec``, ``end_unbuffered``,
                                          ``flushed_unbuffered``,
                                          ``queued_items_unbuffered``,
                                          ``end_once_in_order``, ``block_in_order``,
                                          ``block_of_next_slot``, ``drop_returns_queued``,
                                          ``pop_end_in_order``, ``pop_block_in_order``,
                                          ``drop_marks_head``
llr_store    pbd_llr_store, pbd_ldpc,     ``flush_idle_in_flush`` and
held         pbd_top                      ``flush_marks_queue`` in the store,
                                          ``flush_leaves_idle`` in pbd_ldpc,
                                          ``a_flush_held_bound`` (the flush ends within
                                          32,000 cycles while pbd_out holds its input)
                                          in pbd_top
flush        pbd_ctrl_wdog                ``a_flush_bound``, ``a_flush_hold``
out          pbd_out                      ``a_index_once``, ``a_report_once``,
                                          ``a_report_slot``, ``a_report_tag``
link         pbd_link_check in pbd_demap  ``a_out_order``, ``a_out_beat_owned``,
                                          ``a_out_one_last``, and ``a_in_beat_owned`` on
                                          the input link; ``flush_wait_busy``,
                                          ``flush_wait_marked``, ``flush_wait_no_take``
                                          and ``flush_wait_core_empty`` in pbd_demap
============ ============================ ================================================

The flush bound in pbd_ctrl_wdog holds in simulation only if the data path goes
idle in time, so it checks the instance's idle bound in every top-level test
that flushes. The proofs do not cover the instance as one piece: ordering
through pbd_detect, pbd_estim, pbd_track, pbd_rrec and pbd_ldpc rests on the
top-level scoreboard, which checks one report per descriptor in ring order.

8 Run time
==========

CI runs ``.ci/run`` on the submitting machine, which can have as few as two
cores, and stops a run after 120 minutes. The run must pass within 90 minutes
on two cores and within 30 minutes on eight. ``.ci/run`` prints the wall time
of each step (lint, test, times, coverage, elab, formal and mutants) and of
the whole run. ``make test`` writes the wall and
processor seconds of every build, generator and simulation into the build
folder (``build.time``, ``gen.time`` and ``run.time``), and ``make times``
lists them, slowest first, with their totals.

8.1 Build and run structure
---------------------------

``make test`` starts the top-level build first (``BUILD_FIRST`` in the
Makefile) and then the longest runs (``SLOW_FIRST``), so that the short unit
tests fill the cores at the end of the run instead of one long top-level
run. GNU make starts the prerequisites of every goal, the builds and the
generators, before the first simulation. The top-level build is therefore
named as a goal of its own, or it would share the job slots with every
generator and unit build. The slow-rate watchdog tests switch the stream to
0.25 Msym/s only 300 samples before their first burst.

Parallelism follows the cores that the run may use. ``.ci/run`` calls
``make -j $(nproc)``, and ``nproc`` honours ``taskset``. Each Verilator build
is split in two steps. Verilator itself writes the model with
``--output-split 8000 --output-split-cfuncs 1000`` and ``--verilate-jobs``
set to ``JOBS`` (``nproc`` by default), and the C++ compile of the model then
runs as a sub-make that shares the job slots of the calling make. A build on
its own uses every core, and several builds at once never run more compilers
than ``make -j`` allows.

The sub-make compiles the code that is evaluated every cycle, and the
Verilator run-time library, at -O1, and the code that runs once at -O0
(``VL_OPT`` in the Makefile). The code that runs once holds the
constructors, the random initial values and the tables of the coverage
points, and it is about 40% of the generated source of the top level.
Before, every file was compiled at -O1 (``-CFLAGS -O1``, which Verilator
places after its own -Os), so the simulation code is compiled as before.
``-march=native`` is never used.

One Verilator binary (``top_sim``) serves every top-level test. It holds two
instances (``-GINSTANCES=2`` in ``dv/top/pbd_tb_top.f``), and a test starts
the second with ``+instances=2``. The gate-level build of ``make gate-top``
keeps the bench default of one instance. The
dual-instance tests (``top_e2e_dual`` and the three regression seeds) name
the binary ``top_dual`` in ``dv/top/test.mk``, which maps to ``top_sim`` with
that plusarg. The clock of an instance above ``+instances`` is held low, so
its logic is not evaluated and a single-instance test costs what it costs on
a binary of one instance (section 8.2). Instance 0 takes the bench clock directly,
as before. The idle instance adds no line, branch or cover point that a
single-instance test could miss, because ``make coverage`` counts each source
line and branch once over all instances.

Compiles go through ``ccache`` when the machine has it (``.ci/run`` installs
it), with the cache in ``build/ccache``. Every binary links the same Verilator
run-time objects, which are then compiled once. Verilator does not rewrite
an output file whose text has not changed, so a second ``make`` of an
unchanged tree repeats only the Verilator step and compiles nothing.

``make mutants`` runs ``nproc`` mutants at a time, each with one compile job.
A mutant copy takes the stimulus files of the last ``make test`` with their
times, so its make regenerates only what the mutant touched, and it shares
the compiler cache of ``make test``. How much of a unit's generated code the
cache saves for a mutant was not measured. The mutant binaries are built without
line coverage, as before, with the optimization levels above, and the
binaries of ``make test`` serve ``make coverage`` without a rebuild.

No test was shortened and none was removed. Every test, plusarg, cycle
limit, check, assertion and cover bin of ``make test`` is as before, and so
are the mutants and the target measurements.

The second instance changes the coverage of a single-instance test slightly.
``top_e2e_qpsk`` on a one-instance and on the two-instance build, both with
the flags above, wrote the same log and the same count in every cover bin,
but 61 source lines and 41 branches of ``rtl/`` changed between hit and not
hit, in both directions (8,129 against 8,128 lines hit, 5,265 against 5,266
branches). The likely cause is the random initial state. Verilator draws the
initial values of both instances from the one seed, so registers that are
not reset start from other values in instance 0, as with another ``SEED``.
The merged report of a complete ``make test`` has not been compared before
and after.

8.2 Measurements
----------------

The steps below were measured under ``taskset -c 0,1`` with GNU time on a
machine whose other cores ran a layout flow, while several other builds and
simulations shared cores 0 and 1. The wall times are therefore much longer
than on two idle cores, and only the processor times (user and system) are
comparable. The earlier figures come from ``make times`` after a complete
``.ci/run`` on eight quiet cores, with Verilator at ``-j 4``.

The table below gives each measured step, before the change where a figure
exists, and after it.

=========================================== ================ ================
Step                                        Before           After
                                            (wall / CPU s)   (wall / CPU s)
=========================================== ================ ================
Build of the one-instance top level         850 / 1,076      1,881 / 587
Build of the two-instance top level         846 / 1,309      852 / 763
Verilator step of that build alone          not recorded     48 / 40
Second build of an unchanged tree           not recorded     136 / 41
Build of ``ldpc_sim``                       309 / not kept   725 / 156
Unit builds, generators and runs (51 tests) not recorded     2,404 / 917
``top_e2e_qpsk``, one-instance build        not recorded     94 / 41.6
``top_e2e_qpsk``, two-instance build        not recorded     102 / 41.7
``top_e2e_dual`` (``+instances=2``)         not recorded     289 / 77.5
``top_regress_1`` (``+instances=2``)        450 to 490 wall  842 / 463
``top_ecc``                                 not recorded     275 / 62
Mutant 13 (``ctrl_unit``), copy to verdict  not recorded     334 / 48.7
Mutant 15 (``demap_llr``), copy to verdict  not recorded     159 / 30.2
Mutant 1 (``plan_unit``), copy to verdict   not recorded     61 / 40.2
Mutant 4 (``ldpc_sweep``), copy to verdict  not recorded     337 / 96.3
Mutants 40 to 51, two at a time             not recorded     1,059 / 280
Two-instance build, every file a cache miss not recorded     1,821 / 892
=========================================== ================ ================

The one-instance build after the change was made only to compare, with the
same flags as ``top_sim`` and ``-GINSTANCES=1``. The two ``top_e2e_qpsk``
runs ran at the same time. The unit figures include six common binaries that
had been built once before, so their run-time objects came from the cache.
The mutants ran one at a time, mutant 13 first with an empty cache for
builds without coverage. Mutants 40 to 51 ran through the mutation script
with two jobs on a copy of the tree holding only those rows, before
``rrec_mix`` and ``ldpc_sweep`` were extended, with a compiler cache that
held the unit builds of the unchanged tree. Their 280 processor seconds are what the
twelve rows add to ``make mutants``. On two idle cores that is about 140 s
of wall time if both cores stay busy, which was not measured. The extended
``rrec_mix`` and ``ldpc_sweep`` took 1.2 and 5.5 processor seconds, against
1.3 and 7.7 s before the change under another load, so what they add to
``make test`` is within the spread of these figures. The last row is a second full compile of the
top level through ccache, before its depend mode was set, with every file a
miss. Against the 763 s of the same build without ccache it suggests an
overhead of up to 17% on misses, but the two ran under different loads and
the overhead was not isolated. In depend mode, which skips the extra
preprocessor run of a miss, a build of ``common_fifo`` with an empty cache
took 29.2 processor seconds against 30.4 s without ccache, and the same build
again took 0.8 s from the cache. Depend mode was not measured on the top
level.

``top_regress_1`` and ``top_ecc`` passed on the two-instance binary. The
regression seed went through 6 and 7 resets and 418 and 426 flushes on its
two instances and wrote 372 and 363 reports, and it hit 354 and 343 of the
384 transition bins of each instance. The flush count of instance 0 lies
just below the range of the earlier runs in section 3.3. Seeds 2 and 3 were
not run.

Two instances in one binary cost 176 processor seconds more to build than
one, and save the whole second build. A single-instance test runs as fast on
it as on a binary of one instance.

8.3 Complete runs
-----------------

The latest complete run is that of commit ``d6adfd3``, one continuous
``.ci/run`` on a clean clone with an empty ``HOME`` and ``CI=true`` under
``taskset -c 0,1`` on a machine of 8 cores (AMD EPYC). One layout flow held
two other cores for most of the run, and a simulation campaign held two
more, so memory and caches were shared but the two cores were not. It
passed in 46 minutes 13 seconds, within the two-core bound of 90 minutes.
The steps took the wall times below.

====================== ============ ==========================================
Step                   Wall time    Result
====================== ============ ==========================================
``make lint``          14 s         clean
``make -j 2 test``     2,071 s      131 passed, 0 failed, 1 known failure
                                    (``top_phase``)
``make times``         1 s          4,007 processor seconds in 201 steps
``make coverage``      7 s          95.6% of lines, 96.4% of branches, every
                                    cover-point bin and all 768 transition
                                    bins hit, PASS
``make elab``          24 s         clean
``make -j 2 formal``   130 s        9 proofs and 1 cover task PASS
``make mutants``       522 s        42 rows: 33 killed, 7 proved, 2 waived,
                                    0 open, PASS
All steps              2,773 s      46 minutes, passed
====================== ============ ==========================================

The run before it, on four cores, follows.

The latest complete run is that of commit ``4f76f8d``, on a clean clone
with an empty ``HOME`` and ``CI=true`` under ``taskset -c 0-3`` on a
machine of 8 cores, while two layout flows held the other four. Its
coverage step failed on one MODCOD transition bin (Pawcatuck-BDM Known
Issues, section 1), which ended the run. The bin was then listed, and
``make elab``, ``make formal`` and ``make mutants`` were run by hand on the
same clone and cores. The steps took the wall times below.

====================== ============ ==========================================
Step                   Wall time    Result
====================== ============ ==========================================
``make lint``          20 s         clean
``make -j 4 test``     2,026 s      131 passed, 0 failed, no known failure
``make coverage``      8 s          95.6% of lines, 96.4% of branches, 1
                                    transition bin not hit
``make elab``          30 s         clean
``make -j 4 formal``   86 s         9 proofs and 1 cover task PASS
``make mutants``       305 s        42 rows: 33 killed, 7 proved, 2 waived,
                                    0 open, PASS
====================== ============ ==========================================

``make times`` gave 7,415 processor seconds for the 199 builds, generators
and runs of ``make test``. The baseline of section 8.4 did not finish on
this machine, so no ratio is given, and no two-core run has been made on
this commit.

The run before it follows.

``.ci/run`` was run on a clean clone of commit ``298efce`` with an empty
``HOME`` and ``CI=true`` under ``taskset -c 0,1``. Two layout flows held
four other cores, and two more cores carried short checks outside the run,
so memory and caches were shared but the two cores were not. ``make
coverage`` then failed on two faults of ``dv/scripts/coverage.py``: it asked
``gen_check``, which simulates no RTL, for a coverage database, and it read
the bins of the pilot-layout cover point as modulations. Both were fixed,
the holes of the Block split bins were listed as a known failure (Known
Issues, section 1), and the remaining steps ran again on the same clone,
also under ``taskset -c 0,1``. The steps took the wall times below.

====================== ============ ==========================================
Step                   Wall time    Result
====================== ============ ==========================================
``make lint``          29 s         clean
``make test``          5,265 s      129 passed, 1 known failure
                                    (``top_mcb_flush``)
``make coverage``      9 s          95.5% of lines, 96.4% of branches, Block
                                    split holes listed as a known failure
``make elab``          47 s         clean
``make formal``        121 s        8 of 8 proofs PASS
``make mutants``       645 s        42 rows: 33 killed, 6 proved, 2 waived,
                                    1 open (mutant 43), PASS
All steps              6,118 s      102 minutes
====================== ============ ==========================================

The run stays within the CI limit of 120 minutes but not within the
project's two-core bound of 90 minutes, which it exceeds by about 12
minutes. The multi-block tests added about 2,000 processor seconds to
``make test`` (reduced loss campaign 862 s of simulation and 126 s of
generation, ``top_mcb_overload`` 306 s, ``top_mcb_basic`` 261 s,
``top_mcb_flush`` 193 s, ``top_mcb_throughput`` 115 s, and the longer
``top_target_throughput``), and the build of the top-level binary took
1,957 s of wall time for 1,121 processor seconds, because it shared the two
cores with the generators. ``make times`` gave 8,174 processor seconds for
the 197 builds, generators and runs of ``make test``.

On eight cores the only measurement is the CI check of commit ``c8a1b74``,
which ran ``.ci/run`` on a clean clone in 1,439 s (24 minutes), within the
30-minute bound. That commit predates the multi-block tests, so the
eight-core bound has not been measured on the current test list. The
number of cores and the load of the machine it ran on were not recorded by
the project.

8.4 Processor time of make test
-------------------------------

The aim is a ``make test`` that uses at most 80% of the processor seconds of
commit ``0abfb11``, with every test, seed, burst count, check and cover bin
kept, both measured by ``make times`` on the same machine in the same
session. Two changes brought it there.

* The decoder simulated slowly for two reasons that the RTL can avoid
  without a change of logic. Automatic variables declared inside its
  128-lane loops were given a new random value in every iteration under
  ``--x-initial unique``, and the per-lane select of ``pbd_ldpc_rotate``
  became one 1,024-bit shift per lane. The temporaries are now block
  variables written before they are read, and the rotation selects whole
  lanes with one mask. The decoder unit tests and every top-level test
  write the same reports as before. The old and new rotation were compared
  by simulation for every shift pair with address-coded data, with no
  difference. A ``top_sim`` run of 300,000 cycles of ``top_mcb_basic``
  took 29 to 31 processor seconds instead of 47 to 54, and a build with
  ``--unroll-count 256`` instead was slower and was not kept.
* The stimulus generators were made faster with their output unchanged
  (below).

Both runs were ``make -j 2 test`` under ``taskset -c 0,1`` on the same
machine of 8 cores, with ``ccache`` and an empty build folder. The run of
``0abfb11`` was made on a clean clone while cores 2 to 7 carried layout
flows, helper builds and synthesis runs at a load average of 10 to 15. The
run of the new code is the ``make test`` step of the complete run of
section 8.3, at a load average of about 6.

============================ ================ ================
Steps (processor s)          ``0abfb11``      ``d6adfd3``
============================ ================ ================
Builds (21)                  1,465            978
Stimulus generators          535              121
Runs                         5,113            2,909
Total                        7,112            4,007
============================ ================ ================

The new code takes 56% of the processor time of ``0abfb11``, with two tests
more (``top_mcb_drop`` and ``top_phase``). The two runs were not made under
the same load, and the heavier load of the ``0abfb11`` run inflated its
figure. The 19 unit builds whose code did not change took 575 processor
seconds there against 412 in the new run (a factor of 1.40), and the unit
test runs above one second whose RTL did not change took 27.8 against 22.7
(1.22). Scaled down by these factors (builds by 1.40, generators and runs
by 1.22), the ``0abfb11`` figure would be about 5,680 s, of which the new
code takes about 71%. The aim holds unless the load inflated the old run by
more than a factor of 1.42 overall. Per step, ``top_regress_1`` fell from
355 to 156 s, ``top_target_loss_mcb`` from 673 to 422 s and the ``top_sim``
build from 765 to 493 s.

The generators compute the pulses of a burst in one call, map the data
symbols in one call, pack payload and stream words with NumPy, look up each
lifting size once and load each base graph from py3gpp once per set and
graph. Every LDPC code word still comes from py3gpp's ``_encode_thangaraj``,
and every CRC24A and CRC24B from py3gpp's ``nrCRCEncode``. The decoder model
of the LDPC unit tests gathers its lanes by index and builds py3gpp's
encoder matrices once per code. Every generator call of
``dv/top/test.mk`` was run with the code of commit ``cabcba8`` and with the
changed code for ``SEED`` 1 and 2, and all 873 files and 97 logs of the
distinct calls were identical, as were the 73 files of the unit test
generators at ``SEED`` 1.

Earlier attempts on the build settings are kept for reference. -O2 on the
code evaluated every cycle gave no gain beyond the spread of a loaded
machine, so it stays at -O1, and the code that runs once is compiled at
-O0, which made the top-level build about 7% smaller. A second top-level
binary without ``--coverage-line`` ran a campaign part 5 to 9% faster, which
does not pay for its own build within ``make test``, so it was not kept.

8.5 Earlier step times
----------------------

The step times below were taken with the earlier two binaries, on a shared
machine under a load of 30 to 45 processes on 8 cores, so the wall times are
several times those of an idle machine, and the processor times are higher
too. The builds were made with ``--coverage-user`` alone, without
``--coverage-line``.

=================================================== =========== ============
Step                                                Wall time   CPU time
=================================================== =========== ============
Build of the single-instance testbench              707 s       351 s
Build of the dual-instance testbench                893 s       513 s
Generator of one regression plan (``regress``)      104 s       25 s
Generator of ``target_esn0``                        107 s       51 s
``top_cover``, 344,000 cycles                       528 s       90 s
``top_wdog_detect``, 346,000 cycles                 524 s       84 s
``top_wdog_decode``, 104,000 cycles                 139 s       25 s
``top_regress_1``, 1,000,000 cycles, two instances  3,077 s     619 s
``top_regress_2``, 955,000 cycles, two instances    505 s       489 s
``top_regress_3``, 967,000 cycles, two instances    497 s       495 s
=================================================== =========== ============

The constructed regression plans run about 1,000,000 cycles of two instances
against about 460,000 for the random plans they replace, which took 160 to
180 processor seconds a seed on a less loaded machine, and a third seed is
run. The increase was not measured on equal terms.
