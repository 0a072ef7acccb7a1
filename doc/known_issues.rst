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
top_target_throughput The throughput figure passes (no burst dropped), but the
                      scoreboard finds reported frequencies 40 to 90 LSB from
                      the channel's offset where it allows 33, one Es/N0
                      1.6 dB off, and one 16APSK burst at 15 dB and -0.3%
                      offset that fails to decode.
top_target_esn0       The Es/N0 accuracy figure passes, but the scoreboard
                      finds the same frequency errors as above.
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
* ``make formal``. No SymbiYosys proof exists. The ordering and ownership
  properties are checked only as assertions in simulation.
* ``make pnr`` and the gate-level checks have not been run, and the SRAM macro
  mapping that the layout needs is not done (section 4).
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
* pbd_estim does not measure the timing drift between preamble and postamble.
  ``est.drift`` is always zero and the interpolator phase is fixed per burst.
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
* Early stop in pbd_ldpc ends after an iteration in which every layer check
  passed and no hard decision changed, which can take one iteration more than
  stopping on a zero syndrome alone.

5 Mutants
=========

``make mutants`` runs the 30 faults of ``dv/mutants/mutants.tsv`` in CI, and
24 of them are killed by their tests. Of the six survivors, mutants
15, 19 and 21 are proved equivalent by ``make mutants-equiv`` (eqy with the
sby strategy, a bounded proof of depth 5, listed in
``dv/mutants/equivalent.tsv``), and mutants 7 and 18 are waived in
``dv/mutants/waivers.tsv``, each with its reason. Mutant 22 is still open: its
proof had not finished, and it is listed in ``dv/mutants/open_survivors.tsv``.
The equivalence proofs ran while the demapper was still being edited, and they
have not been run again on the final tree. ``make mutants-equiv`` takes about
20 minutes per demapper setup and is not part of CI.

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
