..
   ============================================================================
   known_issues.rst : open issues, missing features and failing tests
   ============================================================================

######################################
Pawcatuck-BDM Known Issues
######################################

1 Failing tests
===============

The tests below fail on the current design. They stay in ``make test`` and are
named in ``dv/known_failures.txt``, so that they are reported without failing
the run. Each is listed with its reason.

===================== =========================================================
Test                  Reason
===================== =========================================================
top_regress_2         Seed 2, instance 1: tags 80 and 82 are reported FLUSHED
                      where the reference model expects GOOD after the random
                      flush at cycle 350,105, and later overflow drops of the
                      same instance come 70 to 1,080 samples before the write
                      counter reaches the protected start (the specification
                      allows two). Not analysed. Seed 2 also shows the P = 32
                      frequency offset of section 4.
===================== =========================================================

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
* The 10% point of a campaign is taken as the lowest Es/N0 above which every
  measured burst error rate stays below 10%. This rule was chosen after the
  first runs and is stricter than the first crossing.
* The Es/N0 accuracy target is met at P = 64 and 128. At P = 32 the worst
  bias is +0.80 dB in the reduced campaign (``make run-target_esn0``), over
  the 0.5 dB of the requirement. Bursts that must report Es/N0 down to 0 dB
  use the longer preambles.

3 Sign-off targets
==================

The sign-off targets below exist but are not met, or run with limits.

* ``make synth`` of the whole instance takes about one hour in Yosys on one
  core, and setup is not met at 96 MHz. The worst slack is -227.0 ns on the
  reset net, which drives 17,509 data pins of flip-flops without reset
  unbuffered, and -12.55 ns without it, on the unbuffered nets into the
  macro pins of the check-record RAM of pbd_ldpc. Logic paths fail in
  pbd_estim (-0.64 ns, interpolator phase to the Farrow sums) and pbd_out
  (-0.10 ns, payload staging to ``m_axi_wdata_o``). The Pawcatuck-BDM Design
  Description lists them. The timing of that run was taken by ``syn/sta.tcl``
  on the netlist of ``make synth``, started by hand, because the script was
  edited while the run was in progress. The run predates the 7-bit check
  messages of pbd_ldpc, and it has not been repeated.
* ``make pnr`` has not finished on any unit. It was started on pbd_ctrl,
  pbd_plan and pbd_ingest (with its two 8,192-word SRAM macros and the macro
  power grid), with two flows at a time on a shared machine, where pin access
  alone took about 30 minutes per routing stage for the 17,660 cells of
  pbd_ctrl. No unit has routed results, so no DRC count, routed slack or final
  area exists yet. pbd_out, pbd_detect, pbd_demap, pbd_estim, pbd_track,
  pbd_mf, pbd_rrec, pbd_llr_store and pbd_ldpc have not been laid out.
* In those runs pbd_plan missed setup at the slow corner after clock tree
  synthesis by 0.10 ns, on the path from ``cfg_i`` (the descriptor ring base)
  through the 40-bit address sum, and pbd_ingest by 1.02 ns, on the path from
  ``protect_i`` through the 48-bit distance subtract. Every input port has a
  minimum delay of 0 against a propagated clock that reaches the registers 1.3
  to 1.6 ns late, so hold repair pads each input path, here inside the
  arithmetic. pbd_plan now registers its ring settings before the sum. Neither
  unit has been laid out again.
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
* The output proof (pbd_out) and the link proof (pbd_demap) of
  ``make formal`` are bounded, at a depth of 30 cycles. Unbounded attempts
  with abc pdr were stopped after two to five minutes without a result. Their
  properties therefore hold only for the first 30 cycles after reset, which is
  enough for two whole contexts.
* The link rule is proved on pbd_demap only, and its concurrent checker is
  bound into pbd_demap in the demap unit tests only. The other stages rely on
  the top-level scoreboard for order and exactly-once delivery.
* The slot queue is proved at a depth of 4 entries, not the 16 of the
  instance, and pbd_out at a ring of 4 entries with one-word payloads.
* A scrub write that meets a functional write of the same word is tested only
  by ``make run-common_ecc_ram``. Its window of a few cycles cannot be aimed
  at from the ports of the instance.
* The shift table and the Q buffer of pbd_ldpc carry SECDED, but section 9.5
  of the interface specification does not list them, and no top-level test
  plants errors in them.

4 Design limitations
====================

The limitations below are known in the design as it stands.

* The drift estimate of pbd_estim rests on the timing of the 16-symbol unique
  word, so it is less accurate than the bound of section 4.5 of the interface
  specification assumes. In ``make run-estim_unit`` 3 of 10 bursts of 4,096
  symbols at plus or minus 50 ppm and 20 dB are off by more than that bound
  (53 in 2^-22, worst 64). ``top_drift`` passes at seed 1, and other seeds can
  fail. On bursts below about 1,000 symbols the drift estimate is 100 to 500
  in 2^-22 off (RMS), against 210 for 50 ppm, and the interpolator follows a
  line through two noisy timings.
* Bursts with P = 32 report a carrier offset about 40 to 58 LSB above the
  channel's in the random reset regression (pi/2-BPSK, 8PSK and QPSK at 15 to
  17 dB), with no such offset at P = 64 and 128. This lies inside the bound of
  section 4.5 of the interface specification (about 126 LSB), but the
  constant sign points at a bias in the preamble-only estimate, which has not
  been analysed.
* The vertex-to-timing table of pbd_estim is computed for roll-off 0.2. At
  roll-off 0.35 a unique word 0.9 sample off its read centre is timed about
  2.5/256 symbol late, and a preamble 0.25 sample off about 0.3/256 symbol
  early. These figures come from the raised-cosine shape alone.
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
  cycle, while the behavioural arrays of simulation return the old word. Only
  pbd_rrec_rmw checks this by an assertion. It holds a read of an LLR row for
  one cycle while that row is written, and ``make run-rrec_collide`` corrupts
  the stored word at every such meeting to show that no ECC event follows.
  That pbd_ldpc never reads a row in the cycle it writes it follows from the
  column scoreboard and has not been checked by an assertion.
* The rotation and phase-error sums of the pbd_track loop truncate instead of
  rounding, which adds a bias of half an LSB.
* With the reset loop gains and pilots off, a residual frequency of 1e-4
  cycle per symbol leaves 16APSK with a 64-symbol mean phase error of about
  8 degrees while the loop pulls in. ``make run-track_apsk_dd`` passes with
  7.6 degrees at worst against its limit of 8, and another draw of the same
  scenario reached 8.7 degrees with 10 of 920 symbols beyond the decision
  limit. Every requirement target runs with pilots on.
* pbd_estim holds each slot until the unique word at the end of the burst has
  been written, and a stage that waits for samples makes no progress (section
  9.4 of the Pawcatuck-BDM Interface Specification). Its watchdog therefore
  runs for about 2 (N - P) sample intervals, which is 384 (N - P) cycles at
  0.25 Msym/s, so with the suggested limit of 131,072 cycles a burst at that
  rate with N - P above about 340 symbols would be flushed by the pbd_estim
  watchdog. This follows from the rule and the rate and has not been run.
  top_wdog gives pbd_estim a limit of 24,000 cycles at 6 cycles a sample for
  the same reason. The suggested limit or the progress rule of pbd_estim
  must change, and neither has been changed.
* In top_ecc the slot with a double-bit error in one LLR row (8 lanes of one
  row erased) runs all 32 iterations and decodes BAD at high Es/N0. The
  specification allows this, and it has not been investigated.
* Counters skipped by a forward jump of the sample counter are never written.
  A read span that lies wholly inside the skipped counters reads stale samples
  and is not dropped, because the gap lies at the counter after the jump.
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
and 22 are proved equivalent by ``make mutants-equiv`` (eqy with the sby
strategy, k-induction of depth 5 on every partition, listed in
``dv/mutants/equivalent.tsv``), and mutants 7 and 18 are waived in
``dv/mutants/waivers.tsv``, each with its reason. No survivor is open.

Mutant 22 moves the leading-one search of pbd_demap up to bit 32 of a 32-bit
product. That bit is out of range and reads as X, so the added branch is never
taken in simulation and Yosys removes it, which is why no test can kill it.
Its proof keeps pbd_demap_core, whose text is the same in both trees, as a
black box. This leaves 856 partitions instead of about 4,300, and the proof
finishes in about 50 minutes on the shared machine. Control 24 runs the same
setup on mutant 24, which demap_llr kills, to show that the black box does not
hide a fault of pbd_demap. In its one run, eqy reported the first partition
(``amp_nvar_q``) not equivalent within a minute of its start. That run was
stopped after 252 of its 856 partitions for lack of time, so
``make mutants-equiv`` has not yet reported control 24 as refuted.

``make mutants-equiv`` was run for mutant 22 on the RTL of commit fd18a85,
with the setup that commit 5186352 adds, and for mutant 19 and control 17 on
commit 48969ad. The RTL that these setups read is the same in both commits.
Mutants 22 and 19 were proved equivalent, and control 17 was refuted, as it
must be. The proofs of mutants 15 and 21 were not run to the
end on this tree. Each splits pbd_demap_core into about 3,200 partitions and
needs well over an hour on the shared machine, and a rerun of mutant 15 was
stopped after 50 partitions, all of them proved. Their entries in the table
come from the run recorded in commit c75fe57, and rtl/demap has not changed
since commit 13500bd, which precedes it. ``make mutants-equiv`` is not part of
CI.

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

``make coverage`` meets the limit of 90% on lines and branches (95.6% and
96.4%, see the Pawcatuck-BDM Verification Plan, section 6.1). The gaps in the
cover points are listed below.

* The Flush, Reset and Report ring cover points of the verification plan are
  not collected. The flush stage, the AXI phase at a reset and a full report
  ring are not visible to the reference model as it stands.
* The ECC cover point counts the report flags only, not each RAM, and the
  Superframe change point has no bin for a change held for a busy bank.
* No test reaches the Collision or ECC cover points, nor reason FETCH, in
  the instance. Contention slots, ECC upsets and fetch errors are tested at
  unit level only.
* Some bins of the Lifting size cover point cannot be reached. Base graph 1 is
  used only with A above 292, so K' is at least 317 and its lifting sizes
  below 15 cannot occur. With K' of at least 25 and Kb of 6, base graph 2
  cannot use sizes below 5. These bins are still listed as not hit.

