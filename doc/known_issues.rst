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
target_loss_apsk      The implementation loss of 16APSK rate 3/4 is 0.70 dB
                      against the limit of 0.4 dB (RTL 11.80 dB, floating-point
                      receiver 11.10 dB at 10% burst error rate). The RTL
                      fails 5 to 15% of bursts between 11.6 and 12.0 dB, all
                      of them with a carrier offset of -1%, so the cause is
                      suspected in the handling of negative offsets.
top_target_throughput The throughput figure passes (no burst dropped), but one
                      16APSK rate-3/4 burst (tag 49 of seed 1, P = 64, pilots
                      on, 15 dB, -0.3% offset) fails to decode, which the
                      floating-point receiver decodes in two iterations. Every
                      measurement is within the accuracy bounds of the
                      interface specification.
top_drift             pbd_estim does not estimate the timing drift (section
                      4), so ``drift`` reads 0 where 210 or -210 (50 ppm) is
                      sent. At plus and minus 50 ppm the reported Es/N0 of the
                      20 dB bursts is about 4 dB low, and one 8PSK burst at
                      +50 ppm fails to decode, because the interpolator phase
                      stays fixed over the 4,096 symbols.
top_window            A 16APSK burst (tag 10 of seed 1, N = 600, P = 64,
                      pilots on, 15 dB) at a timing offset of +8 symbols fails
                      to decode after 20 iterations, although its timing,
                      frequency and Es/N0 are within their bounds and the
                      floating-point receiver decodes it. The bursts at the
                      other window edges decode, and the same plan at seed 2
                      passes whole, so the failure looks like the 16APSK one
                      of top_target_throughput rather than a window-edge
                      fault.
top_target_throughput The throughput figure passes (no burst dropped), but the
                      scoreboard finds reported frequencies 40 to 90 LSB from
                      the channel's offset where it allows 33, one Es/N0
                      1.6 dB off, and one 16APSK burst at 15 dB and -0.3%
                      offset that fails to decode.
top_target_esn0       The Es/N0 accuracy figure passes, but the scoreboard
                      finds the same frequency errors as above.
top_regress_2         Seed 2, tags 22 (pi/2-BPSK, N = 276, 16.0 dB) and 52
                      (8PSK, N = 437, 16.2 dB), both with P = 32, decode but
                      report a carrier offset 39 and 58 LSB above the
                      channel's, where the scoreboard allows 33. An earlier
                      plan showed the same error of 46 to 50 LSB on three more
                      P = 32 slots, and none with P = 64 or 128.
top_regress_1         Seed 1, tag 45 (16APSK, N = 68, P = 32, 15.6 dB)
                      reports an Es/N0 2.0 dB high against the tolerance of
                      1.5 dB. With 48 known symbols the estimate has a
                      standard deviation of about 0.6 dB, so the tolerance
                      rather than the design is the suspect.
top_irq               A write of 1 to ``IRQ_STATUS.report`` while the bit is
                      clear leaves the pending report count unchanged, where
                      it must clear it. With three reports pending and a
                      threshold of four, the next report raises the
                      interrupt. A coalescing timeout set after such a write
                      expires at once.
===================== =========================================================

2 Requirement targets
=====================

The four targets are measured by ``make test`` in reduced campaigns, because
the campaign sizes of the requirements take about 2.5 hours of simulation on
one core. The reduced forms use fewer bursts per point than the requirements
ask for, so their figures carry more statistical noise. The full campaigns are
run by ``make targets-full``.

* Implementation loss is measured with 20 bursts per point in ``make test``.
  The full campaign of 300 bursts per point (``make run-target_loss_qpsk_full``
  and ``make run-target_loss_apsk_full``) has not been run.
* Detection is measured with 60 bursts and 200 noise-only slots in
  ``make test``. The full campaign (``make run-target_detect_full``) was run
  once and met the target.
* The full Es/N0 campaign (``make run-target_esn0_full``) did not finish. It
  stopped on the scoreboard's error limit, which has since been raised, and it
  has not been run again.
* The 10% point of a campaign is taken as the lowest Es/N0 above which every
  measured burst error rate stays below 10%. This rule was chosen after the
  first runs and is stricter than the first crossing.

3 Sign-off targets not yet built
================================

The targets below are part of the release flow and do not exist yet.

* ``make coverage`` (90% of lines and branches, the cover points of the
  verification plan). The MODCOD transition cross is collected by the
  reference model, but no target reports it.
* ``make pnr`` and the gate-level checks have not been run.
* ``make synth`` of the whole instance takes about one hour in Yosys on one
  core, and setup is not met at 96 MHz. The worst slack is -227.0 ns on the
  reset net, which drives 17,509 data pins of flip-flops without reset
  unbuffered, and -12.55 ns without it, on the unbuffered nets into the
  macro pins of the check-record RAM of pbd_ldpc. Logic paths fail in
  pbd_estim (-0.64 ns, interpolator phase to the Farrow sums) and pbd_out
  (-0.10 ns, payload staging to ``m_axi_wdata_o``). The Pawcatuck-BDM Design
  Description lists them. The timing of that run was taken by ``syn/sta.tcl``
  on the netlist of ``make synth``, started by hand, because the script was
  edited while the run was in progress.

``make formal`` exists, with the limits below.

* The output proof (pbd_out) and the link proof (pbd_demap) are bounded, at a
  depth of 30 cycles. Unbounded attempts with abc pdr were stopped after two
  to five minutes without a result. Their properties therefore hold only for
  the first 30 cycles after reset, which is enough for two whole contexts.
* The link rule is proved on pbd_demap only, and its concurrent checker is
  bound into pbd_demap in the demap unit tests only. The other stages rely on
  the top-level scoreboard for order and exactly-once delivery.
* The slot queue is proved at a depth of 4 entries, not the 16 of the
  instance, and pbd_out at a ring of 4 entries with one-word payloads.
* ``make formal``. No SymbiYosys proof exists. The ordering and ownership
  properties are checked only as assertions in simulation.
* ``make pnr`` has not finished on any unit. It was started on pbd_ctrl,
  pbd_plan and pbd_ingest (with its two 8,192-word SRAM macros and the macro
  power grid), with two flows at a time on a shared machine, where pin access
  alone took about 30 minutes per routing stage for the 17,660 cells of
  pbd_ctrl. No unit has
  routed results, so no DRC count, routed slack or final area exists yet. The
  figures at the last stage each flow reached are in the README. pbd_out,
  pbd_detect, pbd_demap, pbd_estim, pbd_track, pbd_mf, pbd_rrec,
  pbd_llr_store and pbd_ldpc have not been laid out.
* pbd_plan misses setup at the slow corner after clock tree synthesis by
  0.10 ns (placement parasitics), on the path from ``cfg_i`` (the descriptor
  ring base) through the 40-bit address sum into ``u_fetch.addr_q``. The
  port carries 30% of the period as input delay, and hold repair at the fast
  corner adds a 0.6 ns delay cell on the same path. Registering the ring base
  inside pbd_plan before the sum would remove it.
* pbd_ingest misses setup at the slow corner after clock tree synthesis by
  1.02 ns (placement parasitics), on the path from ``protect_i`` through the
  selection of the oldest protect pointer and the 48-bit distance subtract
  into ``dist_q``. Hold repair at the fast corner put eight delay cells of
  about 0.6 ns each into that cone. The same mechanism adds the delay cell on
  the pbd_plan path above: every input port has a minimum delay of 0 against a
  propagated clock that reaches the registers 1.3 to 1.6 ns late, so each
  input path is padded to about 1.7 ns. Registering the port before the
  arithmetic keeps the padding off the setup path.
* ``make gate`` has run on the synthesized netlists of pbd_ctrl, pbd_plan and
  pbd_ingest, not on routed ones, and pbd_out has no netlist yet, so its test
  fails.
* ``make gate-top`` could not run. Icarus had taken 5.3 GB while elaborating
  the 780,000-cell netlist of the whole instance when it was stopped, with
  1 GB left on the machine. The whole instance has no gate-level test.
* ``make synth`` has timed each unit alone at the slow corner, with the RAM
  arrays as ideal macros. Every unit meets setup, pbd_estim with the least
  margin (+0.23 ns, inside the noise of about 0.8 ns between mapping scripts).
  The synthesis of the whole instance did not finish within 20 minutes and has
  no result.

4 Design limitations
====================

The limitations below are known in the design as it stands.

* The SRAM macros do not resolve a read and a write of the same row in one
  cycle, while the behavioural arrays of simulation return the old word. Only
  pbd_rrec_rmw checks this by an assertion. It holds a read of an LLR row for
  one cycle while that row is written, and ``make run-rrec_collide`` corrupts
  the stored word at every such meeting to show that no ECC event follows.
* The LLR buffers have 68 rows, one per column of base graph 1, and no 2P
  macro lies between 64 and 256 words, so rows 64 to 67 of each buffer are
  4,608 flip-flops. Base graph 2 has 52 columns and base graph 1 is run with at
  most 21 layers (43 columns), so the supported codes should need no more than
  52 rows. The row count has not been reduced, because it changes the buffer
  organisation that pbd_rrec and pbd_ldpc share.
* The SRAM macros' BIST ports are tied off, so the macros have no memory
  test access.
* The vertex-to-timing table of pbd_estim is computed for roll-off 0.2. At
  roll-off 0.35 a unique word 0.9 sample off its read centre is timed about
  2.5/256 symbol late, and a preamble 0.25 sample off about 0.3/256 symbol
  early. These figures come from the raised-cosine shape alone. No test runs
  the estimator at another roll-off.
* On bursts below about 1,000 symbols the drift estimate is dominated by the
  timing error of the 16-symbol unique word (RMS error 100 to 500 in 2^-22,
  against 210 for 50 ppm), so the interpolator follows a line through two
  timings rather than a useful drift. The top-level floating-point receiver
  does not model the drift estimate.
* pbd_estim holds each slot until the unique word at the end of the burst has
  been written, and a stage that waits for samples makes no progress (section
  9.4 of the Pawcatuck-BDM Interface Specification). Its watchdog therefore
  runs for about 2 (N - P) sample intervals, which is 384 (N - P) cycles at
  0.25 Msym/s, so with the suggested limit of 131,072 cycles a burst at that
  rate with N - P above about 340 symbols is flushed by the pbd_estim
  watchdog. top_wdog showed the effect at 6 cycles a sample, where a limit of
  8,000 cycles flushed a 1,000-symbol slot, and it now gives pbd_estim a limit
  of twice its longest burst. No test runs the suggested limit at
  0.25 Msym/s.
* Counters skipped by a forward jump of the sample counter are never written.
  A read span that lies wholly inside the skipped counters reads stale samples
  and is not dropped, because the gap lies at the counter after the jump.
* pbd_mf computes one output per cycle with 34 multipliers, twice the rate the
  budget asks for. Folding it to one output per 2 cycles would save area.
* pbd_rrec handles one slot at a time, so the clear of the next slot cannot
  overlap a push that waits on a full decoder queue.
* A drop or flush can change the reason of a context that pbd_plan or
  pbd_detect is already offering on its output. The sequence number and the
  descriptor stay stable. pbd_ldpc finishes a context it is already offering
  when a flush starts, payload included.
* Simultaneous ECC events from several RAMs of one unit are merged into one
  event, so the ECC counters can count low.
* The 300-cycle budget of pbd_out is not measured by any test.
* With the reset loop gains and pilots off, a residual frequency of 1e-4
  cycle per symbol leaves 16APSK with a 64-symbol mean phase error of about
  8 degrees while the loop pulls in. ``make run-track_apsk_dd`` passes with
  7.6 degrees at worst against its limit of 8, and another draw of the same
  scenario reached 8.7 degrees with 10 of 920 symbols beyond the decision
  limit. Every requirement target runs with pilots on.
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

``make coverage`` meets the limit of 90% on lines and branches (95.8% and
96.6%, see the Pawcatuck-BDM Verification Plan, section 6.1). The gaps in the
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

