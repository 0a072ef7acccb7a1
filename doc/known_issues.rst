..
   ============================================================================
   known_issues.rst : open issues, missing features and failing tests
   ============================================================================

######################################
Pawcatuck-BDM Known Issues
######################################

1 Failing tests
===============

No test of ``make test`` fails on the current design, so
``dv/known_failures.txt`` lists none. A test that fails is kept in the suite,
named there and listed here with its reason.

2 Requirement targets
=====================

The four targets are measured by ``make test`` in reduced campaigns, because
the campaign sizes of the requirements take hours of simulation. The reduced
forms use fewer bursts per point than the requirements ask for, so their
figures carry more statistical noise. The full campaigns are run by
``make targets-full``.

* The full campaigns ran once, at seed 1, on the merged design before the
  fixes of the ECC flag path, interrupt coalescing, the registered ring
  settings and protect pointer, and the LLR read hold, none of which is on the
  demodulation path. Each met its target: detection over the whole timing
  window 1 of 500 missed and no false alarm in 2,000 noise-only slots
  (``make run-target_detect_full``), Es/N0 worst bias -0.20 dB at P = 64 and
  128 and +0.45 dB at P = 32 (``make run-target_esn0_full``), and
  implementation loss -0.04 dB for QPSK rate 1/3 and 0.01 dB for 16APSK rate
  3/4 (``make run-target_loss_qpsk_full``, ``make run-target_loss_apsk_full``).
  The Es/N0 campaign ran again, at seed 1, with the ratio timing of pbd_estim,
  and gave a worst bias of -0.19 dB at P = 64 and 128 and +0.43 dB at P = 32
  (``make run-target_esn0_full``). The other full campaigns have not been
  repeated on it.
* The 10% point of a campaign is taken as the lowest Es/N0 above which every
  measured burst error rate stays below 10%. This rule was chosen after the
  first runs and is stricter than the first crossing.
* The Es/N0 accuracy target is met at P = 64 and 128 (worst bias +0.29 dB in
  the reduced campaign, ``make run-target_esn0``). At P = 32 the worst bias
  is +0.79 dB, over the 0.5 dB of the requirement. It lies at 0 dB, where
  only 7 of 12 bursts are detected, and the floating-point receiver shows
  +0.74 dB on the same bursts (``make float-target_esn0``), so the bias comes
  from the bursts that detection keeps rather than from the estimators.
  Bursts that must report Es/N0 down to 0 dB use the longer preambles.

3 Sign-off targets
==================

The sign-off targets below exist but are not met, or run with limits.

* ``make synth`` of the whole instance meets setup at the slow corner after
  ``repair_design -pre_placement``, with a worst slack of +0.70 ns (sample
  buffer macro of pbd_ingest to its SECDED check register), 805,756 standard
  cells with 13,362,085 um2 before buffering and 202 SRAM macros with
  12,665,881 um2. The timing has no wire parasitics, so it is not a sign-off
  figure.
* The worst hold slack of ``make synth`` is -0.52 ns, into the data inputs of
  the check-sign macros of pbd_ldpc with an ideal clock. Hold is repaired by
  the layout flow after clock tree synthesis and is not checked before.
* The address and enable nets of the check-record macros of pbd_ldpc fan out
  to every macro of the array through the SECDED wrapper's multiplexers, and
  rely on buffering (+3.14 ns into any macro input in ``make synth``). A
  register per macro group would add a read cycle to the decoder pipeline and
  has not been built.
* ``make pnr`` has not finished on any unit, after two attempts. In the
  second, pbd_ctrl, pbd_plan, pbd_ingest and pbd_out ran on the current RTL,
  four flows at a time on a shared machine, and reached detailed routing,
  whose first iterations still left thousands of violations when the runs
  were stopped after about three hours. Setup was met after clock tree
  synthesis in every unit (+0.00 to +0.03 ns), and the estimate after global
  routing misses it by 0.16 ns (pbd_ctrl), 0.50 ns (pbd_plan), 2.50 ns
  (pbd_ingest) and 0.88 ns (pbd_out), because timing repair stops before
  global routing. pbd_ingest also misses hold by 1.35 ns after global
  routing, into the address pins of a sample-buffer macro, and its worst
  setup path runs from the registered read data of a bank through the SECDED
  check. No unit has routed results, so no DRC count, routed slack or final
  area exists. pbd_detect, pbd_demap, pbd_estim, pbd_track, pbd_mf, pbd_rrec,
  pbd_llr_store and pbd_ldpc have not been laid out.
* Every input port has a minimum delay of 0 against a propagated clock that
  reaches the registers 1.3 to 1.6 ns late, so hold repair pads each input
  path. The constraint has been left as it is.
* ``make gate`` has run on the synthesized netlists of pbd_ctrl, pbd_plan and
  pbd_ingest, not on routed ones, and pbd_out has no netlist yet, so its test
  fails.
* ``make gate-top`` has not been run as one command. Its steps were run one
  at a time on a netlist of ``make synth`` (780,771 cells) made before the
  last RTL changes, and the netlist of the current RTL has not been
  simulated. The Icarus reset test passed on it in 8,756 cycles. It drives
  no samples and completes no AXI4 transfer, so unknown values that only
  traffic would expose are not checked, and the Verilator run is two-state.
  The Verilator run of ``top_e2e_qpsk`` on it passed, with all ten slots
  good (Pawcatuck-BDM Verification Plan, section 6.2).
  The steps took more than three hours on a shared machine, most of it in
  the Icarus run, Verilator, the C++ build and the top-level run.
* The link rule is proved on pbd_demap only, and its concurrent checker is
  bound into pbd_demap in the demap unit tests only. The other stages rely on
  the top-level scoreboard for order and exactly-once delivery.
* The slot queue is proved at a depth of 4 entries, not the 16 of the
  instance, and pbd_out at a ring of 4 entries with one-word payloads.
* A scrub write that meets a functional write of the same word cannot be aimed
  at from the ports of the instance. ``make run-top_scrub_meet`` reaches it
  by planting an error before scrub reads under traffic, in the two LLR
  buffers and the four decoder memories only. It measured 29 meetings in
  133,901 cycles at seed 1, all in the LLR buffers, the check signs and the Q
  buffer. The sample buffer is not reached, and its case rests on
  ``make run-common_ecc_ram``.

4 Design limitations
====================

The limitations below are known in the design as it stands.

* The drift estimate of pbd_estim rests on the timing of 14 of the 16
  unique-word symbols, and it is less accurate than the bound of section 4.5
  of the interface specification assumes. In ``make run-estim_unit`` the RMS
  error on 5 bursts of 4,096 symbols at -50 ppm and 20 dB is 28.1 in 2^-22,
  against the standard deviation of 10.6 behind the bound of 54, and the
  largest error on the 10 bursts at plus and minus 50 ppm is 40. A burst can
  therefore exceed the bound now and then. On bursts below about 1,000
  symbols the drift estimate is 85 to 385 in 2^-22 off (RMS), against 210 for
  50 ppm, and the interpolator follows a line through two noisy timings.
* Bursts with P = 32 report a carrier offset about 40 to 58 LSB above the
  channel's in the random reset regression (pi/2-BPSK, 8PSK and QPSK at 15 to
  17 dB), with no such offset at P = 64 and 128. This lies inside the bound of
  section 4.5 of the interface specification (about 126 LSB). The unit test
  shows no such offset at roll-off 0.2 (8 bursts of 1,000 symbols at 15 dB,
  errors of -42 to +41 LSB with mixed signs, ``make run-estim_unit``), and the
  cause at the top level has not been found.
* The timing tables of pbd_estim hold for the root-raised-cosine coefficient
  sets of section 3.3 of the interface specification. Other coefficients in
  a set bias the timing and drift estimates.
* pbd_mf computes one output per cycle with 34 multipliers, twice the rate the
  budget asks for. A folded filter at one output per two cycles with 17
  multipliers was built and measured (30,738 cells and 522,530 um2 against
  55,063 and 841,354, ``make synth TOP=pbd_mf``), but it is not part of the
  design, because ``make run-mf_random`` counts the 32-sample warm-up and the
  pipeline fill against the budget of two cycles per output, which a filter
  at exactly that rate cannot meet (4,041 cycles for 2,000 outputs).
* The LLR buffers have 68 rows, one per column of base graph 1, and no 2P
  macro lies between 64 and 256 words, so rows 64 to 67 of each buffer are
  4,608 flip-flops. The supported codes should need no more than 52 rows. The
  row count has not been reduced, because it changes the buffer organisation
  that pbd_rrec and pbd_ldpc share.
* The SRAM macros' BIST ports are tied off, so the macros have no memory test
  access.
* The SRAM macros do not resolve a read and a write of the same row in one
  cycle, while the behavioural arrays of simulation return the old word.
  pbd_ram_1r1w asserts that no such meeting reaches an array mapped to
  macros, in every test, and the scrub of the SECDED wrappers waits for a
  cycle without a functional access to its word. The assertion covers the
  tests that ran, not every reachable state.
* The rotation and phase-error sums of the pbd_track loop truncate instead of
  rounding, which adds a bias of half an LSB.
* With the reset loop gains and pilots off, a residual frequency of 1e-4
  cycle per symbol leaves 16APSK with a 64-symbol mean phase error of about
  8 degrees while the loop pulls in. ``make run-track_apsk_dd`` passes with
  7.6 degrees at worst against its limit of 8, and another draw of the same
  scenario reached 8.7 degrees with 10 of 920 symbols beyond the decision
  limit. Every requirement target runs with pilots on.
* pbd_detect counts only the samples it takes as progress, not the samples
  written while it waits for its search window, which section 9.4 of the
  Pawcatuck-BDM Interface Specification counts. The wait is about 65,000
  cycles at 0.25 Msym/s, so only a limit below that would trip pbd_detect on
  a stream that still flows. No test runs such a limit.
* In top_ecc the slot with a double-bit error in one LLR row (8 lanes of one
  row erased) runs all 32 iterations and decodes BAD at high Es/N0. The
  specification allows this, and it has not been investigated.
* In top_ecc_ldpc a double-bit error in the first shift table entry makes that
  edge's shift read as zero for the whole decode, and the slot decodes BAD at
  15 dB after 32 iterations, with 33 uncorrectable reads counted. A single-bit
  error in the same entry is counted 32 times. The specification allows both,
  and the difference of one read has not been explained from the ports.
* pbd_ingest holds four forward jumps. After a fifth within one buffer length,
  a slot that starts below the end of the oldest jump is dropped with GAP even
  where its read span meets no skipped counter (section 2.2 of the interface
  specification). The reference model keeps every jump and does not model
  this floor, so only ``make run-ingest_random`` tests it.
* pbd_rrec handles one slot at a time, so the clear of the next slot cannot
  overlap a push that waits on a full decoder queue.
* A drop or flush can change the reason of a context that pbd_plan or
  pbd_detect is already offering on its output. The sequence number and the
  descriptor stay stable. pbd_ldpc finishes a context it is already offering
  when a flush starts, payload included.
* Simultaneous ECC events from several RAMs of one unit are merged into one
  event, so the ECC counters can count low.
* The 300-cycle budget of pbd_out is not measured by any test.
* Early stop in pbd_ldpc ends after an iteration in which every layer check
  passed and no hard decision changed, which can take one iteration more than
  stopping on a zero syndrome alone.

5 Mutants
=========

``make mutants`` runs the 30 faults of ``dv/mutants/mutants.tsv`` in CI, and
24 of them are killed by their tests. Of the six survivors, mutants 15, 19, 21
and 22 are proved equivalent by ``make mutants-equiv`` (listed in
``dv/mutants/equivalent.tsv``), and mutants 7 and 18 are waived in
``dv/mutants/waivers.tsv``, each with its reason. No survivor is open.

The last run of each setup is given below, with the wall time on one core of
a shared machine. Each ran on a copy of ``rtl/`` at the commit named, and the
RTL is the same in both commits.

=========== ============================= =========== ============================
Setup       Proof                         Commit      Result
=========== ============================= =========== ============================
mutant 15   pbd_demap_core, merged tree   a5fbc67     equivalent, 74 partitions,
                                                      7 minutes
mutant 21   pbd_demap_core, merged tree   a5fbc67     equivalent, 74 partitions,
                                                      6 minutes
control c1  pbd_demap_core, merged tree   a5fbc67     refuted at ``tree_q``
mutant 22   pbd_demap, core black box     9046222     equivalent, 856 partitions,
                                                      21 minutes
control 24  pbd_demap, core black box     9046222     refuted at ``amp_nvar_q``,
                                                      the first partition
mutant 19   pbd_track_loop                9046222     equivalent, 262 partitions,
                                                      7 minutes
control 17  pbd_track_est                 9046222     refuted at ``valid_q``
=========== ============================= =========== ============================

Mutant 22 moves the leading-one search of pbd_demap up to bit 32 of a 32-bit
product. That bit is out of range and reads as X, so the added branch is never
taken in simulation and Yosys removes it, which is why no test can kill it.
Its proof keeps pbd_demap_core, whose text is the same in both trees, as a
black box. This leaves 856 partitions instead of about 4,300. Control 24 runs
the same setup on mutant 24, which demap_llr kills, to show that the black box
does not hide a fault of pbd_demap.

Mutant 15 runs the last loop of pbd_demap_core to a fifth LLR lane that does
not exist, and mutant 21 saturates an LLR that equals the limit to the limit.
Both change the last pipeline stage only. eqy splits the packed max-log tree
register of pbd_demap_core into about 3,100 of the 3,200 partitions, and at
about 1.5 s a partition each proof needs over an hour. Their setups merge
those partitions into one and prove it by k-induction of depth 2, which
suffices because every tree register is an output of the merged partition. Control c1 is a deliberate
test bug inside the merged partition (the tree keeps the smaller metric), and
it must be refuted there. The sat strategy of eqy was tried first on the
merged partition and reported neither a proof nor a counterexample for
control c1 within five steps, where smtbmc refutes it in the first. The sat
strategy is therefore not used, and the proofs of mutants 15 and 21 that it
gave in that trial are not counted.

6 Out of scope
==============

The features below are outside this release, each for the reason given.

* Multi-code-block bursts are not supported, so a payload must fit one code
  block. They are later work.
* Soft combining of retransmitted bursts across superframes is not supported.
  It is later work.
* Interference cancellation on contention slots is not supported. It is later
  work, and a collision is only reported.
* 32APSK is not supported. It is later work.
* Carrier hopping between slots is not supported. It is later work.
* Lifting sizes above 128 and redundancy versions other than 0 are rejected as
  unsupported. The code set is a subset of NR by specification.

7 Coverage
==========

``make coverage`` meets the limit of 90% on lines and branches (95.8% and
96.5%, see the Pawcatuck-BDM Verification Plan, section 6.1). The gaps in the
cover points are listed below.

* Every bin of the Flush, Reset and Report ring cover points is hit except
  Flush ``watchdog_x_decode``, because no test lets a watchdog of pbd_rrec,
  pbd_ldpc or pbd_out expire.
* The watchdog that started a flush is not visible at the ports, so the Flush
  point crosses the cause with the stage group of the abandoned slot rather
  than naming each watchdog. The Report ring bin for a ring freed in the cycle
  of a check is approximated from the ports.
* The ECC cover point counts the report flags only, not each RAM, and the
  Superframe change point has no bin for a change held for a busy bank.
* No test reaches the Collision cover point, nor reason FETCH, in the
  instance. Contention slots and fetch errors are tested at unit level only.
  Both bins of the ECC cover point are hit by top_ecc_ldpc.
* Some bins of the Lifting size cover point cannot be reached. Base graph 1 is
  used only with A above 292, so K' is at least 317 and its lifting sizes
  below 15 cannot occur. With K' of at least 25 and Kb of 6, base graph 2
  cannot use sizes below 5. These bins are still listed as not hit.

