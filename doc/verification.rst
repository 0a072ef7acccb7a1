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
self-checking SystemVerilog testbenches in Verilator, with assertions on and
random initial state. Stimulus is constrained-random on fixed seeds, and
coverage decides where more stimulus is needed.

The top-level testbench contains the following models of the outside devices:

* a channelizer model that replays pulse-shaped bursts with AWGN, carrier and
  timing offset and phase noise, quantized to 12 bits and recorded as sent;
* a controller model that writes registers and plans, consumes reports and
  services the interrupt;
* an AXI4 memory model with random backpressure on every channel.

A passive monitor per instance feeds one transaction-level reference model per
instance, which maps every descriptor to its expected report and payload. The
reference model and the tests are written from the specification. The
scoreboard checks one report per descriptor in ring order, the report fields,
and the payload of every report marked good. Expected values come from the
reference model or from an independent implementation, never from the design.

Bursts, LDPC encodings, rate matching and CRCs come from a Python generator
that uses py3gpp 0.6.0 and NumPy at fixed seeds. It runs at test time and
writes its output into the build folder. A NumPy floating-point receiver with
the same algorithms runs on the recorded samples for the implementation-loss
comparison.

A reset of one instance also resets that instance's port of the memory model
and its controller model, as the AXI reset rule requires.

2 Unit tests
============

Units whose behaviour is hard to reach from the top level have testbenches of
their own, each against an independent model. They are listed below with their
state at the time of writing.

================ ================ =========================================== ========
Test             Unit             Checks                                      State
================ ================ =========================================== ========
common_secded    SECDED codec     every single-bit and double-bit error       written
                                  pattern at each data width used
common_fifo      pbd_fifo         full throughput, full and empty, clear,     written
                                  random backpressure
common_ecc_ram   ECC RAM          clear after reset, read latency, correction written
                                  and flags, scrub against functional writes
common_cordic    CORDIC           rotation and vectoring accuracy over the    written
                                  full angle range
plan_unit        pbd_plan         code parameters of random descriptors       written
                                  against an independent derivation, reject
                                  reasons and their order, lateness, overlap
                                  across the counter wrap, queue release at
                                  the window start, superframe requests
ingest_unit      pbd_ingest       chunk readiness against the write counter,  planned
                                  round robin, cancel with end marker, gap
                                  marking, overflow drop with reads in flight
mf_unit          pbd_mf           filter outputs against a model,             planned
                                  interleaved chunks of both requesters with
                                  one delay line each, coefficient set per
                                  epoch
detect_unit      pbd_detect       metric, peak, second peak, decision and     planned
                                  coarse frequency against a model, zero
                                  metric and zero energy
estim_unit       pbd_estim        timing, frequency and phase against a       planned
                                  model, branch choice at 2% offset
track_unit       pbd_track        phase tracking, Es/N0 and unique-word       planned
                                  errors, every pilot layout
demap_unit       pbd_demap        LLRs of all four constellations against a   planned
                                  model, saturation
rrec_unit        pbd_rrec         LLR buffer contents against a model,        planned
                                  cursor offsets of -1, 0 and +1 symbols
                                  modulo the non-filler count for 2, 3 and 4
                                  bits per symbol and small Zc, all-zero LLRs
ldpc_unit        pbd_ldpc         decoded bits, iterations, syndrome and CRC  planned
                                  against a model for both base graphs and
                                  every lifting size, stalls, double-bit
                                  error mid-decode
================ ================ =========================================== ========

3 Top-level tests
=================

The top-level tests run the whole instance between the testbench models. They
are listed below with their state at the time of writing.

===================== ============================================================ ========
Test                  Checks                                                       State
===================== ============================================================ ========
top_e2e_qpsk_bg2      fixed-seed QPSK bursts on base graph 2, pilots off, decode    planned
                      to the model's payloads at high Es/N0
top_reset             reset in mid-traffic at each AXI phase (address handshake,    planned
                      inside a read burst, inside a write burst, waiting for a
                      write response), an access in the first cycle after reset,
                      then a full decode
top_regs              reset values, access types, SLVERR cases, W1C, the LO/HI      planned
                      latch, interrupt coalescing
top_commit            sets committed before, during and after the prefetch of      planned
                      their superframe, a parity-bad first descriptor, a flipped
                      superframe bit, a superframe without slots, the bank each
                      slot used
top_reject            parity, fetch error, every unsupported rule, late,           planned
                      overlapping, touching, out-of-order and wrap-crossing
                      entries, an entry after a counter jump of more than 2^47
top_muted             all-zero samples and all-zero channel LLRs                   planned
top_flush             flush with reads in flight at each front-end stage, with     planned
                      the report ring full and both buffers busy, with future
                      slots queued, and the idle bound
top_overflow          overflow forced with reads in flight at each front-end       planned
                      stage, followed by slots that must still decode
top_stale             back-to-back 1,000- and 4,096-symbol bursts after an idle    planned
                      gap
top_staging_crc       a bit of the payload staging flipped by force                planned
top_phase             2% offset, pilots off, 15 dB, P = 32, 1,000- and             planned
                      4,096-symbol bursts, payload and Es/N0
top_impl_loss         implementation-loss target                                   planned
top_detection         detection target                                             planned
top_throughput        throughput target                                            planned
top_esn0              Es/N0 accuracy target at P = 64 and P = 128, with the        planned
                      figure at P = 32 measured and listed
top_corner_wrap       back-to-back bursts across the sample-counter wrap           planned
top_corner_graphs     a base-graph and lifting-size change on every slot           planned
top_corner_offset     carrier offset at the 2% edge                                planned
top_corner_collision  two overlapping terminals in a contention slot               planned
top_corner_ecc        a double-bit error in LLR memory mid-decode                  planned
top_corner_wdog_axi   a watchdog flush during an AXI write burst                   planned
top_regression        random plans on two instances with resets and flushes at     planned
                      random intervals
===================== ============================================================ ========

The checks of every top-level test include the three invariants: every
accepted plan entry yields exactly one report in slot order, no payload is
marked good without both syndrome and CRC passing, and each LLR buffer is
owned by exactly one of rate recovery and the decoder.

4 Requirement targets
=====================

The four targets of the requirements are measured by ``make test``. They are
listed below. The results column is filled from ``make test`` once the tests
exist.

================== ============================================================= ================ ========================
Target             Requirement                                                   Test             Result
================== ============================================================= ================ ========================
Implementation     Es/N0 at 10% burst error rate within 0.4 dB of the NumPy      top_impl_loss    not yet measured
loss               floating-point receiver, QPSK rate 1/3 and 16APSK rate 3/4,
                   1,000-symbol bursts, 1% carrier offset, 300 bursts per point,
                   0.2 dB steps
Detection          at most 1% missed bursts over 500 QPSK rate-1/5 bursts at     top_detection    not yet measured
                   that code's 10% error-rate point, at most 2 false alarms in
                   2,000 noise-only slots
Throughput         back-to-back bursts of 1,000 symbols or more at 8 Msym/s      top_throughput   not yet measured
                   with 8-symbol guards and 20 iterations, none dropped for
                   lack of decoder time
Es/N0 accuracy     reported bias within 0.5 dB from 0 to 15 dB on 1,000-symbol   top_esn0         not yet measured
                   bursts
================== ============================================================= ================ ========================

5 Cover points
==============

Coverage is collected per instance. The main cross is the MODCOD-to-MODCOD
transition crossed with the burst outcome. A MODCOD is the pair of modulation
(four values) and base graph (two values), so there are 64 transitions between
consecutive reports of one instance, each crossed with the six outcomes of the
report. The regression test closes the holes that directed tests leave.

The further cover points are listed below.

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

The make targets are listed below with their state at the time of writing. CI
runs ``make lint test elab``.

=========== ========================================================================== =========
Target      Checks                                                                     State
=========== ========================================================================== =========
lint        Verilator -Wall and slang on each shipped build, every waiver with a       exists
            reason
test        every unit and top-level test, and the four requirement targets            exists
elab        Yosys reads the whole design and finds no unintended latch,                exists
            combinational loop, undriven or multiply driven net
coverage    90% of RTL lines and branches, every exclusion with a reason, and the      planned
            cover points of section 5
formal      SymbiYosys proofs at small sizes of context ordering and exactly-once      planned
            delivery, LLR buffer ownership, the slot queue and the flush progress
            bound, each property also run as concurrent SVA in Verilator
mutants     30 one-line RTL faults drawn across the units, half in control logic,      planned
            each applied to a copy and run against the test that must catch it
synth       full-size synthesis and timing                                             planned
pnr         one instance through the OpenROAD flow on IHP SG13G2, with a gate-level    planned
            test of the synthesized netlist
=========== ========================================================================== =========

A target marked as existing is defined in the Makefile with its script in the
repository. ``make test`` runs the tests of sections 2 and 3 that are written,
and the four requirement targets are not yet measured. A bounded formal proof
states its depth. Mutant faults are deliberate test
bugs, kept in one table with the old text, the new text and the test that
catches each.
