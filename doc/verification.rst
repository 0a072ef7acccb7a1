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
                                 with end markers, counter jumps, double-bit
                                 errors, start near the counter wrap, no
                                 sample during the clear, flush with open
                                 requests, the overflow holder order and a
                                 single drop pulse
mf_random         pbd_mf         outputs against a reference convolution for
                                 all four sets (two of them saturating) and
                                 both epochs, interleaved and separate
                                 chunks with backpressure, throughput
detect_unit       pbd_detect     decision, peak, second peak, timing and
                                 coarse frequency against a floating-point
                                 model for every hypothesis, fractional
                                 offsets near the low operating point, noise
                                 only, muted carrier, contention pairs,
                                 reject, gap, ECC, drop and flush cases, the
                                 search time against its budget, protect
                                 pointer and busy
estim_unit        pbd_estim      timing, frequency and phase RMS errors per
                                 group within 1.25 times the floating-point
                                 model plus one report step (200 for phase),
                                 symbol stream order, count, end flags and
                                 decisions, drop, flush, gap and skipped
                                 slots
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
track_demap_chain pbd_track and  pbd_track into pbd_demap, LLR signs against
                  pbd_demap      model LLRs for every modulation
demap_llr         pbd_demap      LLRs of all four constellations against
                                 exact max-log values, saturation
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
  services the interrupt
* an AXI4 memory model with random backpressure on every channel, which
  checks the 4 KB rule and the write strobes.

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

Every burst sent at 10 dB or more must decode. Its report is checked against
the channel with the tolerances below.

================ ==========================================
Field            Tolerance
================ ==========================================
esn0             1.5 dB
timing           1/4 symbol
freq             33 / 65,536 cycle per symbol
iterations       at most the limit, exactly it without
                 early stop
uw_errors        at most ``SH_UW_THR``
================ ==========================================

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
top_idle_overlap   a counter jump and a long idle stretch, entries after them
                   accepted
================== ===============================================================

The top-level tests below are planned and not yet written.

===================== =========================================================
Test                  Checks
===================== =========================================================
top_phase             2% offset, pilots off, 15 dB, P = 32, 1,000- and
                      4,096-symbol bursts, payload and Es/N0
top_staging_crc       a payload staging bit flipped by force in the instance
top_corner_graphs     a base-graph and lifting-size change on every slot,
                      every modulation
top_corner_offset     carrier offset at the 2% edge
top_corner_collision  two overlapping terminals in a contention slot
top_corner_ecc        a double-bit error in an LLR buffer mid-decode
top_corner_wdog_axi   a watchdog flush during an AXI write burst
top_regression        random plans on two instances with resets and flushes at
                      random intervals
===================== =========================================================

A flipped staging bit and a double-bit error in the check memory are
exercised at unit level by out_unit and ldpc_basic, not in the instance.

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
outcome. A MODCOD is the pair of modulation (four values) and base graph (two
values), so there are 64 transitions between consecutive reports of one
instance, each crossed with the six outcomes, 384 bins in all. The cross is a
covergroup of the reference model, sampled on every report whose descriptor
has good parity and a supported code. No make target collects or reports it
yet. pbd_llr_store also carries RTL cover points for a push on a full decoder
queue and a flush with a buffer queued or in the decoder.

The further cover points below are planned.

============================ ===================================================
Cover point                  Bins
============================ ===================================================
Reject reason                every reason code
Preamble length              32, 64, 96, 128, each with pilots on and off
Lifting size                 every size up to 128, both base graphs
Pilot layout                 every value of the data-region length modulo 64
Collision                    empty, single, collision on contention slots
Flush                        started by register and by each watchdog, while
                             each stage holds a slot
Reset                        at each AXI phase of both directions
Superframe change            pending set applied, bank copied unchanged,
                             change held for a busy bank
ECC                          corrected and uncorrectable in each RAM
Report ring                  full, and freed in the cycle of a report check
Sample counter               wrap inside a slot, gap inside a read span
============================ ===================================================

6 Sign-off targets
==================

The make targets are listed below with their state. CI runs ``make lint``,
``make test``, ``make elab`` and ``make mutants``.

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
coverage    90% of RTL lines and branches, every exclusion with a reason, and the      planned
            cover points of section 5
formal      SymbiYosys proofs at small sizes of context ordering and exactly-once      planned
            delivery, LLR buffer ownership, the slot queue and the flush progress
            bound, each property also run as concurrent SVA in Verilator
synth       synthesis and slow-corner timing, per unit (the full-size run has no       per unit
            result)
pnr         one instance through the OpenROAD flow on IHP SG13G2, with a gate-level    started
            test of the synthesized netlist
=========== ========================================================================== =========

``make pnr`` lays the instance out unit by unit, because the whole instance is
far above the size the flow routes in a session. Every unit has its own work
folder under ``build/pnr``. ``syn/pnr_check.sh`` reads the reports of each
unit and fails on a missing report or line, a flow error, an unrouted net, a
router DRC violation, negative setup or hold slack at the slow or fast corner,
or a port without both a minimum and a maximum delay. ``make gate`` runs a
short Icarus test on the netlist of each laid-out unit with the kit's cell
models and ``-gno-specify``. Every test starts from unknown state, applies
reset, checks that every control output is known from then on, and drives one
transfer whose expected result comes from the Pawcatuck-BDM Interface
Specification. ``make gate-top`` runs the same kind of test on the
synthesized netlist of the whole instance. The units laid out and the results
are listed in the README and the Pawcatuck-BDM Known Issues.

The mutation script draws faults at a fixed seed from a fixed operator list
and keeps them in one table with the file, line, old text, new text and the
test that must catch each. ``make mutants`` runs them after ``make test``,
against passing tests only. A mutant is killed when its test fails through
its checks or its watchdog, and a build failure is not a kill. The first 30
faults are in ``dv/mutants/mutants.tsv``. Survivors are proved equivalent by
``make mutants-equiv`` or waived in ``dv/mutants/waivers.tsv`` with a reason,
and the state of each is given in the Pawcatuck-BDM Known Issues. The synth
results per unit are given in the Pawcatuck-BDM Design Description. A bounded
formal proof will state its depth.
