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
                                 counters, W1C and the interrupt line,
                                 coalescing by count and timeout, flush by
                                 register, watchdogs, scrub ticks, commits
                                 before, during and after their superframe
plan_unit         pbd_plan       code parameters of 600 random descriptors
                                 against an independent derivation, with
                                 ring wrap, backpressure, read errors and
                                 doorbells during a fetch; every reject
                                 reason, a parity-bad first descriptor,
                                 entries across the counter wrap, the stored
                                 end ageing out and kept across a flush, drop
                                 and flush marks, the protect pointer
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
                                 and minus 2%, the estimation budget on every
                                 burst, ``drift`` of every burst at 0 dB or
                                 more within its bound, P = 32 to 128 at
                                 coefficient set 2, symbol stream order,
                                 count, end flags and decisions, drop, flush,
                                 gap and skipped slots
track_esn0        pbd_track      Es/N0 bias at 0 to 15 dB, P = 64 and 128,
                                 pilots off
track_esn0_pilots pbd_track      Es/N0 bias with pilots on, P = 32 measured
                                 and listed only
track_mods        pbd_track      phase tracking of every modulation, pilots
                                 on and off
track_mods_bp     pbd_track      the same with output backpressure
track_pilots      pbd_track      every data-region length modulo 64
track_uw          pbd_track      ``uw_errors`` and ``uw_ok`` for 0 to 7
                                 flipped unique-word symbols
track_drop_bp     pbd_track      drops at every phase of a slot, with
                                 backpressure
track_flush       pbd_track      flushes at every phase of a slot and at each
                                 cycle after the last input symbol
track_flush_bp    pbd_track      the same with backpressure
track_rate        pbd_track      cycles per symbol on a 4,096-symbol burst
                                 against the budget of 4, pilots off
track_rate_pilots pbd_track      the same with pilots on
track_apsk        pbd_track      16APSK tracking at the reset loop gains,
                                 pilots on, residual frequency of either sign
track_apsk_dd     pbd_track      the same with pilots off
track_demap_chain pbd_track and  pbd_track into pbd_demap, LLR signs against
                  pbd_demap      model LLRs for every modulation
demap_llr         pbd_demap      LLRs of all four constellations against
                                 exact max-log values, saturation, rate
                                 within each slot
demap_llr_bp      pbd_demap      the same with backpressure
demap_flush       pbd_demap      flushes at every phase of a slot
demap_flush_bp    pbd_demap      the same with backpressure
rrec_offsets      pbd_rrec,      LLR buffer contents against a model for
                  pbd_llr_store  lengths of -1, 0 and +1 symbols around the
                                 non-filler span, Qm of 2 to 4 and small Zc
rrec_offsets_gaps pbd_rrec       the same with source gaps and slow decoder
                                 pops and releases
rrec_mix          pbd_rrec       data, not-detected, late, gap and overflow
                                 slots, all-zero and saturating LLRs,
                                 correctable upsets
rrec_flush        pbd_rrec       flush with one buffer queued and the other in
                                 the decoder
rrec_rate         pbd_rrec       cycles per symbol for every Qm
rrec_reset        pbd_rrec       reset in mid-traffic, next context in the
                                 first cycle after reset
rrec_owner        pbd_llr_store  blocked decoder-side accesses trip exactly
                                 the expected ownership assertions
ldpc_basic        pbd_ldpc       decoded bits, iterations, syndrome and CRC
                                 against a bit-true model, contexts without a
                                 buffer, early stop on and off, bad CRC, a
                                 double-bit error in the check memory
ldpc_sweep        pbd_ldpc       both base graphs and all eight lifting sets
                                 with random layers and iteration limits,
                                 with backpressure
ldpc_budget       pbd_ldpc       20 iterations of full base graph 2 and of
                                 base graph 1 at large and small Zc, against
                                 the decode and iteration budgets
ldpc_flush        pbd_ldpc       flushes at random points of a decode
out_unit          pbd_out        reports and payloads against a model, bits
                                 past A zero, ring full with a staged
                                 payload, error and slow responses, a flipped
                                 staging bit caught by the CRC recheck, the
                                 4 KB rule
================= ============== ==============================================

The rate recovery model is cross-checked against a direct NumPy
implementation of sections 5.4.2.1 and 5.4.2.2 of TS 38.212. The decoder
model is written from the decoder description, and its code blocks are
encoded with py3gpp.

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
checks the gap, overflow and flush rules against the samples sent. The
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
(``float_rx.py --accuracy``). A slot that another burst of the plan overlaps
(the second terminal of a contention slot) is not checked against the bounds,
and the model logs each slot it leaves out.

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

================== ===============================================================
Test               Checks
================== ===============================================================
top_e2e_qpsk       QPSK bursts on base graph 2 at 8 and 1 Msym/s, every one good
top_e2e_dual       the same plan on two instances sharing the memory model
top_reset          reset at each AXI phase (read address, inside a read burst,
                   write address, inside a write burst, waiting for a write
                   response), a register read in the first cycle after reset
                   and its ready within four cycles, then a clean decode
top_regs           reset values, unmapped addresses, read-only and static
                   registers, SLVERR on a pending commit, W1C, the LO/HI latch
top_commit         sets committed before, during and after the prefetch of their
                   superframe, a superframe without slots, a parity-bad first
                   descriptor, the bank each slot used
top_reject         parity, every unsupported rule, overlapping, touching and
                   out-of-order entries, bursts across the counter wrap, a late
                   entry
top_muted          muted carrier with P = 64 and 128, an empty slot, good bursts
                   around them
top_b2b_long       back-to-back 1,000- and 4,096-symbol bursts after an idle
                   stretch, with decoys one buffer length earlier
top_wrap           back-to-back bursts with the counter wrap inside a search
                   window
top_overflow       overflow behind a report ring held full, every drop reported,
                   later slots good
top_overflow_early the same, ring released after the first drop
top_overflow_mid   the same, ring released after the third drop
top_flush          flush while one slot decodes, one is in the front end and one
                   waits, the idle bound, a payload burst held across the flush,
                   restart
top_gap            counter gaps inside a burst, where two read spans overlap,
                   outside every span and in a search window, the gap and drop
                   counters
top_skip           a slot whose whole read span lies in counters skipped by a
                   jump, over a decoy burst of the same code one buffer
                   earlier, and a slot that loses the end of its burst to a
                   jump whose gap lies past its span, both dropped with GAP
top_idle_overlap   a counter jump and a long idle stretch, entries after them
                   accepted
top_drift          4,096-symbol 16APSK and 8PSK bursts at 20 dB with symbol-rate
                   offsets of +50, -50 and 0 ppm, decoded, ``drift`` and the
                   other measurements within their bounds
top_window         bursts at timing offsets of 0, plus and minus 7.75, 8 and 8.25
                   symbols between neighbours at 8-symbol guards, decoded, with
                   ``timing`` within its bound
top_corner_offset  carrier offsets of plus and minus 2% for QPSK and 16APSK with
                   P = 64 and 128, pilots on and off, 1,000-symbol bursts, and
                   for 300-symbol QPSK with P = 32 and 4,096-symbol 16APSK with
                   pilots off, decoded, ``freq`` within its bound
top_regress_1      random plans on two instances sharing the memory model, each
top_regress_2      instance reset at random intervals, random flushes and
                   backpressure, every report checked by the model of its
                   instance (seeds 1 and 2, section 3.3)
top_ecc            single- and double-bit errors planted in the sample buffer
                   (data region, before the second pass), in the LLR buffer
                   and the check memory while the decoder runs, the
                   double-bit LLR error just after a decoder write of its
                   row, report flags and outcome of each slot and the ECC
                   counters
top_wdog           detection watchdog flush with the sample stream held and a
                   payload burst held after two beats, the flush bound, the
                   burst completed, every report in ring order, restart at the
                   next slot, then pbd_out watchdogs on withheld B responses
                   and withheld W ready without a flush
top_wdog_slow      a 1,000-symbol burst at 0.25 Msym/s with the suggested
                   watchdog limits decoded without an expiry, then the stream
                   held inside the next burst until the pbd_estim watchdog
                   expires, no earlier than its limit, and that burst flushed
top_contention     two terminals 2 dB apart in one contention slot, 12 and
                   3 symbols apart, the collision flag and a good payload only
                   from the stronger, one terminal alone, an empty contention
                   slot
top_irq            report coalescing by count and by timeout, the pending count
                   cleared by a write of one, masks, W1C, then service by the
                   controller model
top_mixed          all four constellations and preamble lengths, pilots on and
                   off, a base-graph and lifting-size change on every slot,
                   early stop on and off at 6 to 20 iterations committed per
                   superframe, 8 and 0.25 Msym/s, the counter wrap inside a
                   burst, random backpressure
top_rolloff        the four roll-off sets switched by superframe commits,
                   16APSK bursts at 20 dB
top_flush_random   five register flushes at random points under traffic, each
                   ended within 32,000 cycles
top_scrub          scrub at 256 cycles corrects single-bit errors planted in
                   words no slot reads in both LLR buffers and both check
                   memories, then decodes with the scrub on
top_ecc_ldpc       single- and double-bit errors planted in the shift table
                   after its write at the setup of a decode and in the Q buffer
                   after a write during the decode, 32 iterations, report flags
                   and outcome of each slot, three clean slots after them, the
                   ECC counters and ``IRQ_STATUS.error``, and no scrub access
                   seen with the scrub off
top_scrub_meet     scrub at 256 cycles under 14 back-to-back 400-symbol slots
                   decoded at 32 iterations, a single-bit error planted before
                   scrub reads of both LLR buffers and all four decoder
                   memories, no write-back after a meeting, every write-back
                   restoring the word, every slot GOOD, the ECC counters at
                   least the number planted, and at least one meeting
================== ===============================================================

Every top-level test ends by reading every statistics and error counter and
comparing it with the reference model, which counts the reports since the last
reset by outcome and flag, the AXI write errors and the counter gaps. A test
that causes watchdog expiries sets their number. The ECC counters must be
zero unless a test plants errors, and then at least the number planted,
because a word read twice counts twice.

The top-level tests below are planned and not yet written.

===================== =========================================================
Test                  Checks
===================== =========================================================
top_phase             2% offset, pilots off, 15 dB, P = 32, 1,000- and
                      4,096-symbol bursts, payload and Es/N0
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

The regression runs two instances on one memory model from the dual-instance
build, with a plan drawn at a fixed seed per test. The plan is a stream of
slots of 64 to 599 symbols, 8 to 63 symbols apart, with random modulation,
preamble length, pilots and payload length, so that both base graphs occur.
K' is kept at or below 0.8 E, because codes closer to rate 1 leave too few
parity bits to decode at any Es/N0. Eight in ten slots carry a
burst at 15 to 18 dB, one in ten a burst at -2 to 4 dB whose outcome is not
predicted, and one in ten no burst. Between them the plan holds unsupported and
parity-bad entries, entries that start inside the slot before them (OVERLAP)
and entries whose window lies 40,000 samples behind their neighbour (LATE).
Both channelizer models replay the same stream, each at its own pace.

Each instance runs in episodes. An episode starts with a reset of 1 to 64
cycles, which also resets the instance's memory port and controller model,
then brings the instance up with a random iteration limit and early stop
setting and random backpressure (40 to 100% ready, up to 8 cycles latency).
During the episode the testbench posts the plan in order, one doorbell per
batch, with at most 12 descriptors outstanding. A slot is posted once its
window start is 800 to 8,000 samples ahead of the write counter and passed
over when it is closer. An overlap entry is posted only directly behind the
slot it overlaps, and a late entry only once its window is more than 15,836
samples behind the write counter. About one pause in 33 starts a flush. The
episode ends after 30,000 to 150,000 cycles with the next reset, wherever the
traffic stands. Descriptors fetched before a reset get no report, and the
entries among them whose windows are still ahead are posted again in the next
episode. After 400,000 cycles the instances stop posting, every
fetched descriptor must be reported within 150,000 cycles, and the model of
each instance has checked every report. The choices of each instance come
from its own generator seeded by the test, independent of ``SEED``.

A run of either seed takes about 460,000 cycles and 160 to 180 CPU seconds on
the shared build machine. Each instance goes through 4 resets and 7 to 15
flushes and writes about 100 to 110 reports, of which 46 to 71 are GOOD, 3 to
6 BAD, 6 to 11 NOT_DETECTED, 16 to 23 REJECTED and 10 to 19 FLUSHED. No slot
was dropped. Both seeds pass since pbd_estim ends each stream once. Seeds 1
and 3 were also run by hand (generator ``--seed 1`` and
``--seed 3``) and passed, with no watchdog expiry, on a build of commit daf65ed
with a trace in the flush sequencer. The RTL of that build differs from the
current one only in the jump table of pbd_ingest, which the regression does
not reach because it plays no counter gap.

The transition cross of the two seeds together, read from their coverage
databases with the report code of ``make coverage``, is given below. Each cell is a transition
from the MODCOD of the row to that of the column, and its letters are the
outcomes hit (G good, B bad, N not detected, R rejected, D dropped, F
flushed). Every dot is a hole.

::

   instance 0: 91 of 384 bins hit (letters are the outcomes hit, G=good B=bad N=not_detected R=rejected D=dropped F=flushed)
     from \ to  BPSK-BG1 BPSK-BG2 QPSK-BG1 QPSK-BG2 8PSK-BG1 8PSK-BG2 APSK-BG1 APSK-BG2
     BPSK-BG1     ......   ......   ......   G.....   ......   ......   ......   ......
     BPSK-BG2     .....F   G..R..   G.....   G.NR..   GB....   G.NR.F   GB....   .BNR.F
     QPSK-BG1     ......   G.N...   ......   G....F   ......   ......   ......   ......
     QPSK-BG2     ......   G....F   G....F   G..R.F   G.....   G..R.F   G.N..F   G.N..F
     8PSK-BG1     ......   G.....   ......   ...R..   ......   GB.R..   ......   G.N...
     8PSK-BG2     ......   G..R.F   GB....   GB.R.F   G.N...   G.NR..   GB.R.F   G.N...
     APSK-BG1     ......   G.N...   ......   G....F   G.....   G....F   G.....   G.N...
     APSK-BG2     ......   G..R..   G.....   G....F   G.....   G....F   G.NR..   GB....
   instance 1: 90 of 384 bins hit (letters are the outcomes hit, G=good B=bad N=not_detected R=rejected D=dropped F=flushed)
     from \ to  BPSK-BG1 BPSK-BG2 QPSK-BG1 QPSK-BG2 8PSK-BG1 8PSK-BG2 APSK-BG1 APSK-BG2
     BPSK-BG1     ......   ......   ......   ......   ......   ......   ......   ......
     BPSK-BG2     ......   G..R..   G.....   G.N..F   GB...F   G.NR.F   .B...F   .BNR.F
     QPSK-BG1     ......   ..N...   ......   G....F   ......   ......   ......   ......
     QPSK-BG2     ......   G....F   G.....   G..R.F   G.....   G..R..   G.N..F   G.N..F
     8PSK-BG1     ......   G.....   ......   ...R..   ......   GB.R.F   ......   G.N...
     8PSK-BG2     ......   G..R.F   GB....   GBNR..   G....F   G.NR.F   GB.R.F   G.N..F
     APSK-BG1     ......   G.N..F   ......   G.....   .....F   G....F   G.....   G.N...
     APSK-BG2     ......   G....F   G.....   G....F   G.....   G..R.F   G..R..   GB....

The regression leaves these holes:

* DROPPED is never hit, because no slot overflowed and the regression plays no
  counter gap.
* pi/2-BPSK with base graph 1 needs a rate above 0.67 with A above 292, which
  a slot of at most 599 symbols reaches only rarely, so its row and column are
  nearly empty.
* BAD comes only from the low-Es/N0 bursts, one slot in ten, and so is missing
  from most transitions.
* QPSK and 8PSK with base graph 1 also need the longer slots, so their
  transitions are fewer and several are not hit at all.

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
Implementation     Es/N0 at 10% burst error rate within     ``make run-target_loss_qpsk_full`` no RTL result
loss               0.4 dB of the floating-point receiver,   ``make run-target_loss_apsk_full`` recorded
                   QPSK rate 1/3 and 16APSK rate 3/4,
                   1,000-symbol bursts, 1% carrier offset,
                   300 bursts per point, 0.2 dB steps
Detection          at most 1% missed bursts over 500 QPSK   ``make run-target_detect_full``    no RTL result
                   rate-1/5 bursts at that code's 10%                                          recorded
                   error-rate point, at most 2 false alarms
                   in 2,000 noise-only slots
Throughput         back-to-back bursts of 1,000 symbols or  ``make run-target_throughput``     no RTL result
                   more at 8 Msym/s with 8-symbol guards                                       recorded
                   and 20 iterations, none dropped for lack
                   of decoder time
Es/N0 accuracy     reported bias within 0.5 dB from 0 to    ``make run-target_esn0_full``      no RTL result
                   15 dB on 1,000-symbol bursts, judged at                                     recorded
                   P = 64 and 128, P = 32 listed only
================== ======================================== ================================== =================

The throughput campaign has one form, which is the full one and also runs in
``make test``. ``make float-<test>`` runs the floating-point receiver alone
on a campaign's stimulus.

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
* The ring is full when a read of ``RPT_PROD`` returns ``RING_SIZE`` more than
  the last ``RPT_CONS`` written. The exact cycle in which pbd_out checks for
  room is not visible at the ports, so the bin for a ring freed in the cycle
  of a check is approximated by the next write burst within 16 cycles of the
  consumer index write.

pbd_llr_store and pbd_rrec_rmw carry RTL cover properties (a push on a full
decoder queue, a flush with a buffer queued or in the decoder, forwarding in
the read-modify-write pipeline). ``make coverage`` lists them with their hit
counts from the database.

6 Sign-off targets
==================

The make targets are listed below with their state. CI runs ``make lint``,
``make test``, ``make coverage``, ``make elab``, ``make formal`` and
``make mutants``.

=========== ========================================================================== =========
Target      Checks                                                                     State
=========== ========================================================================== =========
lint        Verilator -Wall and slang on the instance build, every waiver with a       exists
            reason
test        every unit and top-level test of sections 2 and 3, and the reduced         exists
            campaigns of section 4
elab        Yosys reads the whole design and finds no latch, combinational loop,       exists
            undriven or multiply driven net
mutants     one-line RTL faults drawn across the units, half in control logic, each    exists
            applied to a copy of the tree and run against the test that must catch
            it
coverage    90% of RTL lines and branches, every exclusion with a reason, and the      exists
            cover points of section 5
formal      SymbiYosys proofs at small sizes of context ordering and exactly-once      exists
            delivery, LLR buffer ownership, the slot queue and the flush progress
            bound, each property also run as concurrent SVA in Verilator (section 7)
synth       synthesis and slow-corner timing of the whole instance with SRAM macros,   not met
            or of one unit
pnr         one instance through the OpenROAD flow on IHP SG13G2, with a gate-level    started
            test of the synthesized netlist
=========== ========================================================================== =========

``make pnr`` lays the instance out unit by unit, because the whole instance is
far above the size the flow routes in one run. Every unit has its own work
folder under ``build/pnr``. ``syn/pnr_check.sh`` reads the reports of each
unit and fails on a missing report or line, a flow error, an unrouted net, a
router DRC violation, negative setup or hold slack at the slow or fast corner,
or a port without both a minimum and a maximum delay. The gate-level tests
of the unit netlists and of the whole instance are described in section 6.2.
The units laid out and the results are listed in the README and the
Pawcatuck-BDM Known Issues.

The mutation script draws faults at a fixed seed from a fixed operator list
and keeps them in one table with the file, line, old text, new text and the
test that must catch each. ``make mutants`` runs them after ``make test``,
against passing tests only. A mutant is killed when its test fails through
its checks or its watchdog, and a build failure is not a kill. The first 30
faults are in ``dv/mutants/mutants.tsv``. Survivors are proved equivalent by
``make mutants-equiv`` or waived in ``dv/mutants/waivers.tsv`` with a reason,
and the state of each is given in the Pawcatuck-BDM Known Issues. The synth
results per unit are given in the Pawcatuck-BDM Design Description.

``make mutants-equiv`` runs eqy on each survivor that has a setup in
``dv/mutants/equiv``. The gold tree is a copy of ``rtl/`` and the gate tree
the same copy with the mutant applied. A proof passes only when eqy reports
every partition equivalent. Every kind of setup has a control, which runs the
same setup on a fault that a test kills, or on a deliberate test bug of
``dv/mutants/equiv/controls.tsv`` where no drawn fault fits. A control passes
only when eqy reports a partition that is not equivalent, and its run stops
there. ``make mutants-equiv`` is not part of CI, because one setup runs for
up to an hour.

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
The random reset regression ends a failed run through ``$finish`` instead,
so that its transition cross is kept. A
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

``make coverage`` also prints the cover points of section 5 and the RTL cover
properties, each bin that was not hit by name, and the transition cross of
each instance. A bin that is not hit is listed and never counted as hit. The
cover points do not decide the pass of the target, only the two totals do.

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
``make mutants`` builds 30 copies through the same rules, so it clears
``COVER_FLAGS`` and builds them without coverage.

6.2 Gate-level tests
--------------------

``make gate`` runs a short Icarus test on the netlist of each laid-out unit
with the kit's cell models and ``-gno-specify``. Every test starts from
unknown state, applies reset, checks that every control output is known from
then on, and drives one transfer whose expected result comes from the
Pawcatuck-BDM Interface Specification.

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
                                                 register and ``STATUS``. While
                                                 ``init_done`` reads 0, no sample may have
                                                 been accepted and no AXI4 request issued. A
                                                 doorbell write is read back, and
                                                 ``STATUS`` is checked again 200 cycles
                                                 later. The cycle limit is 2,000.
top_wrap       Verilator with the standard       ``top_wrap`` of section 3.2 with the
               cells written out as logic and    top-level testbench, memory model and
               the kit's SRAM models in their    reference model, from random initial
               ``FUNCTIONAL`` form               state, at a limit of 200,000 cycles
============== ================================= ==========================================

The Icarus run does not wait for the RAM clears, which take about 8,500
cycles, more than an hour at the 2 cycles a second that Icarus reached on the
whole instance in an earlier run. The
end of the clears is seen only in the Verilator run, which cannot start its
first slot before ``init_done``. Note that an unknown value that appears only
when the clears finish is therefore not caught. ``top_wrap`` is the default
test because it decodes five bursts in fewer than half the cycles of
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
Icarus compile and reset test together  2,700 s   ``GATE_RESET_TIMEOUT`` plus 900 s
Icarus reset test (``vvp``)             1,800 s   ``GATE_RESET_TIMEOUT``
Stimulus generation, cell rewrite       600 s     ``GATE_STEP_TIMEOUT``, each
Verilator, C++ compile                  3,600 s   ``GATE_BUILD_TIMEOUT``, each
Test run                                5,400 s   ``GATE_RUN_TIMEOUT``
======================================= ========= =====================================

The figures below were measured by one ``make gate-top`` on the netlist of
``make synth`` from the released RTL (805,756 cells, 112,228 flip-flops, 202
SRAM macros). The machine was shared, with a load average near 30 on eight
cores, and the static timing of ``make synth`` was still running during the
Icarus steps and the cell rewrite. Times are wall-clock times under that load.

======================================= ========== ============ ===============================
Step                                    Wall time  Peak memory  Result
======================================= ========== ============ ===============================
Icarus compile (``iverilog``)           346 s      8.1 GB       built
Icarus reset test (``vvp``)             319 s      3.0 GB       failed at cycle 224, see below
Stimulus generation                     5 s        43 MB        five slots
Cell rewrite (``cells.py``)             88 s       0.25 GB      805,554 cells, 30 types
Verilator                               1,083 s    6.1 GB       350 MB of C++
C++ compile, -O0, 4 jobs                1,176 s    2.2 GB       built
``top_wrap`` run                        685 s      59 MB        passed, 5 reports good
``make gate-top`` as a whole            3,703 s    8.1 GB       failed (reset test)
======================================= ========== ============ ===============================

In the reset test every control output was low in reset except
``m_axi_bready_o``, which pbd_out ties high, so the test fails against the
reset rule of section 9.6 of the Pawcatuck-BDM Interface Specification. Every
other check passed. The control outputs were known at every falling edge from
the release to the end at cycle 224, the ID and version registers read back
their reset values, ``STATUS`` read 0x00000001 (``init_done`` 0) at cycles 17
and 224 with no sample accepted and no AXI4 request before either read, and
the doorbell write read back.

In ``top_wrap`` the reference model checked all five reports and payloads
across the sample-counter wrap without an error, and every slot was good. The
last report came at cycle 62,838. The target as a whole failed only through
the reset test above.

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

The proofs take about 120 s of processor time in all, and ``make -j2 formal``
took 169 s of wall time on a shared machine.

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

Negative checks were run once by hand on copies of the RTL, and each of these
faults fails its proof: a FIFO read pointer that does not wrap at depth 3, a
slot queue head that is offered while empty, an LLR release without a held
buffer, a flush that leaves the decoder's hold bits, a flush end that waits
for requests to stop, a producer index of pbd_out that steps by two, a report
address of pbd_out off its ring slot, and an abort end beat of pbd_demap
without its last flag. The last three fail in the induction step, on the
lemmas and on ``p_index`` for the producer index.

The proofs are listed below.

============= ========================= ============== ======================================
Proof         Unit and size             Engine, depth  Properties
============= ========================= ============== ======================================
fifo_depth3,  pbd_fifo, depth 3 and 4,  abc pdr,       words leave in push order, each once,
fifo_depth4   8-bit words               unbounded      also across a clear; count, ready and
                                                       valid agree with pushes less pops
plan_queue    pbd_plan_queue, depth 4   abc pdr,       contexts leave in the order of their
              (16 in the instance)      unbounded      sequence numbers, each once and only
                                                       after their check; the count equals
                                                       descriptors fetched less contexts
                                                       issued, drops and flushes included
llr_store     pbd_llr_store, both       abc pdr,       each owner bit matches a holder model
              buffers and the           unbounded      (rate recovery, decoder queue,
              two-entry queue                          decoder); a queued job names a queued
                                                       buffer; a release of a buffer the
                                                       decoder does not hold has no effect;
                                                       the cycle after a flush starts both
                                                       buffers belong to rate recovery and no
                                                       job carries a buffer; idle only with
                                                       both buffers in rate recovery
flush         pbd_ctrl_wdog (flush      smtbmc         a flush is active for at most 32,000
              sequencer, watchdogs)     k-induction,   cycles when every stage is idle from
                                        depth 4,       31,999 cycles after its start; start
                                        unbounded      and done pulses
out           pbd_out, ring of 4        smtbmc         the producer index equals contexts
              entries, one-word         k-induction,   taken less the one in progress; one
              payloads                  depth 3,       report burst per context, at its ring
                                        unbounded      slot, in order; report word 0 carries
                                                       the context's tag; the report event
link          pbd_demap as the          smtbmc         contexts leave in arrival order, each
              representative stage      k-induction,   once; an output beat is offered only
                                        depth 3,       after its data context was handed
                                        unbounded      over; a stage that is not busy has
                                                       sent exactly one last beat for every
                                                       data context it handed over
============= ========================= ============== ======================================

The harnesses assume the following of the neighbours:

* plan_queue: the fetch writes only into a free entry, and the check finishes
  only a waiting entry and numbers entries consecutively (checked in
  simulation by ``a_check_numbered``).
* llr_store: rate recovery hands over only a buffer that it owns, under the
  same index in the job and its context. Decoder releases and all buffer
  accesses are free. The RAM wrapper is replaced by a stand-in without storage
  whose read data are free values.
* flush: stage activity, watchdog limits and flush requests are free. The
  bound of 31,999 cycles on the stages is the specification's flush bound less
  the cycle the sequencer needs to see them idle.
* out: the ring configuration is static, software moves the consumer index
  forward and never past the producer index, a write response follows the last
  beat of its burst, and payload words are zero. The tags are taken modulo 8.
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
                                          ``idle_owned_by_rrec``
flush        pbd_ctrl_wdog                ``a_flush_bound``, ``a_flush_hold``
out          pbd_out                      ``a_index_once``, ``a_report_once``,
                                          ``a_report_slot``, ``a_report_tag``
link         pbd_link_check in pbd_demap  ``a_out_order``, ``a_out_beat_owned``,
                                          ``a_out_one_last``, and ``a_in_beat_owned`` on
                                          the input link
============ ============================ ================================================

The flush bound in pbd_ctrl_wdog holds in simulation only if the data path goes
idle in time, so it checks the instance's idle bound in every top-level test
that flushes. The proofs do not cover the instance as one piece: ordering
through pbd_detect, pbd_estim, pbd_track, pbd_rrec and pbd_ldpc rests on the
top-level scoreboard, which checks one report per descriptor in ring order.
