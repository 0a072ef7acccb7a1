..
   ============================================================================
   known_issues.rst : open issues, missing features and failing tests
   ============================================================================

######################################
Pawcatuck-BDM Known Issues
######################################

1 Failing tests
===============

A test that fails on the current design is kept in the suite, named in
``dv/known_failures.txt`` and listed here with its reason, so that
``make test`` reports it as a known failure and not as a pass. Four tests
are listed at present.

* ``estim_accuracy`` fails in 5 of its 12 groups on its RMS margin alone.
  No timing or drift report lies beyond its bound of section 4.5 of the
  Pawcatuck-BDM Interface Specification. The RMS of the drift error is
  1.29 Cramér-Rao deviations at roll-off 0.05 and 30 dB, 1.37 and 1.29 at
  0.1 (20 and 12 dB) and 1.26 at 0.35 and 20 dB, and that of the timing
  error 1.40 at roll-off 0.2 and 12 dB, where the test allows 1.25. The
  model of the estimator gives the same figures within 0.04, and section 4
  gives the causes.

* ``top_flush_held_wdog`` fails at seed 1 on its timing margin alone. Ten
  200-symbol QPSK slots (tags 0 to 9) pile up behind a report ring of two
  that software holds full, with a ``WDOG_LIMIT`` of 4,000 cycles on
  pbd_detect. No watchdog expires while the stream flows. The pbd_detect
  watchdog expires once the stream is held, the flush ends 69 cycles after
  its start, and the reports are right (tag 0 GOOD, tags 1 to 9 FLUSHED).
  The test sees the expiry 3,979 cycles after the cycle at which it saw the
  stream stop, where it requires at least 4,000. The watchdog counts from
  the last sample written, and the test takes the stop from a poll of the
  stream position that can come some tens of cycles after that sample, so
  the margin the test requires is not the one the design counts. The test is
  left unchanged.
* ``track_pullin`` fails on 16APSK at 15 dB. The phase loop of a burst
  without pilots, at P = 32 and with the reset gains, stays in lock up to a
  residual frequency of 63 in 2^-16 and loses lock at 95, while the bound of
  ``freq`` of section 4.5 of the Pawcatuck-BDM Interface Specification is
  127 there. Both bursts at 95 and both at 127 slip to a neighbouring
  point. The other constellations hold lock beyond their bounds at the 10%
  point of their P = 32 pilots-off codes, and 16APSK at 19.9 dB holds it up
  to its bound of 72 (section 4 gives the figures). A residual near the
  bound is a five-sigma error of the preamble estimate, so the test sets a
  requirement that the loop does not meet, rather than a common failure.
* ``target_loss_mcb`` measures 0.43 dB at seed 1 in its reduced form of 12
  bursts per point, over the 0.4 dB limit, after the interpolator change
  (section 2 gives the figures). It passed at 0.37 dB before that change.

2 Requirement targets
=====================

The four targets are measured by ``make test`` in reduced campaigns, because
the campaign sizes of the requirements take hours of simulation. The reduced
forms use fewer bursts per point than the requirements ask for, so their
figures carry more statistical noise. The full campaigns are run by
``make targets-full``.

* The four full campaigns ran at seed 1 on the RTL of commit ``c8a1b74``
  and meet their targets: 1 of 500 bursts missed and no false alarm in
  2,000 noise-only slots (``make run-target_detect_full``), a worst Es/N0
  bias of -0.19 dB at P = 64 and 128 with +0.43 dB at P = 32
  (``make run-target_esn0_full``), a loss of -0.07 dB for QPSK rate 1/3
  (``make run-target_loss_qpsk_full``), and a loss of 0.01 dB for 16APSK
  rate 3/4, with the RTL at 10% burst error rate at 11.22 dB against
  11.21 dB for the floating-point receiver
  (``make run-target_loss_apsk_full``). The 16APSK campaign ran under its
  make target, and the figures of the other three were computed from their
  runs by the campaign script with the target's arguments. The later
  changes of pbd_estim and pbd_detect up to the weighted preamble frequency
  estimate moved work in time only, and left every result of
  ``make run-estim_unit`` and ``make run-detect_unit`` unchanged. The
  weighted estimate, the interpolator of pbd_estim, coefficient sets 0
  and 1, the on-time timing step of pbd_estim and the early stop of
  pbd_ldpc changed after that, and no full campaign has been run again, so
  these figures hold for the earlier estimator and interpolator only.
* The 10% point of a campaign is taken as the lowest Es/N0 above which every
  measured burst error rate stays below 10%. This rule was chosen after the
  first runs and is stricter than the first crossing.
* The Es/N0 accuracy target is met at P = 64 and 128 (worst bias +0.24 dB in
  the reduced campaign, ``make run-target_esn0``, and -0.42 dB at roll-off
  0.05, ``make run-target_esn0_r005``). The -0.42 dB lies at 0 dB, where the
  floating-point receiver shows -0.46 dB on the same bursts, and with 12
  bursts per point the mean there has a standard deviation of about 0.2 dB,
  so the reduced form at roll-off 0.05 can fail at another seed. At P = 32
  the worst bias at roll-off 0.35 is +0.73 dB, over the 0.5 dB of the
  requirement. It lies at 0 dB, where only 7 of 12 bursts are detected, and
  the floating-point receiver shows +0.65 dB on the same bursts, so the bias
  comes from the bursts that detection keeps rather than from the
  estimators.
  Bursts that must report Es/N0 down to 0 dB use the longer preambles.
* The implementation loss on a multi-block code (4,096-symbol 16APSK bursts
  with five code blocks each, same 0.4 dB rule) is 0.43 dB in its reduced
  form of 12 bursts per point at seed 1 (``make run-target_loss_mcb``), over
  the limit, so ``target_loss_mcb`` is listed as a known failure. The RTL
  reaches 10% burst error rate at 11.95 dB as it did with the earlier
  interpolator, while the floating-point receiver, which shares the
  interpolator, moved from 11.58 to 11.52 dB. The RTL loses 2 of 12 bursts
  at 11.6 and 11.8 dB where the floating-point receiver loses none. The
  cause has not been looked into. The full form gave -0.05 dB with the
  earlier interpolator (``make run-target_loss_mcb_full``, RTL of commit
  ``da5bec2``) and has not been run again.

3 Sign-off targets
==================

The sign-off targets below exist but are not met, or run with limits.

* ``make synth`` of the whole instance meets setup at the slow corner after
  ``repair_design -pre_placement``, with a worst slack of +0.702 ns, on the
  RTL of commit ``cb44853``: 675,049 standard cells with 11,412,603 um2
  before buffering and 203 SRAM macros with 12,762,147 um2. The timing has
  no wire parasitics, so it is not a sign-off figure, and the worst hold
  slack of -0.70 ns with an ideal clock is left to the layout flow.
* The units are laid out alone and the instance is not assembled, so the
  nets between units are timed only through the port bounds of each unit
  (Pawcatuck-BDM Design Description, section 7.2), and the clock skew
  between the ``clk_i`` pins of two units is not timed at all.
* The delay cells that ``syn/grt_clock_delay.tcl`` puts at the clock root
  are sized on an ideal-wire arrival, a lower bound, so the routed arrival
  overshoots ``insertion_fast``. The earliest fast-corner arrivals of the
  five passing units are 0.596 to 0.714 ns against 0.5 ns. The extra delay
  costs the output paths setup slack at the slow corner, and the extra
  capture delay makes the inputs need hold buffers (249 in the repair after
  global routing of a trial run of pbd_ctrl).
* The cover ``flush_wait_abort_held`` of pbd_track (a flush wait in
  ``ST_ABORT`` with a context on offer) was no longer reached by any test of
  ``make test`` once the outputs of pbd_track were registered, and
  ``make coverage`` failed on it. It was removed. Whether that state can
  still occur has not been worked out, and no test aims at it.
* ``rtl/common`` holds two two-entry register slices of the same function,
  ``pbd_slice`` (used by pbd_out and pbd_demap) and ``pbd_skid`` (used by
  pbd_detect, pbd_rrec, pbd_track and pbd_estim_interp, with a mark input).
  One of them can serve all six units.
* ``fs_o`` of pbd_mf leaves through the read multiplexer of its output
  queue, and met its output bound by only +0.011 ns at the slow corner in
  the layout of pbd_mf.
* The flow times both corners in one OpenSTA session, which takes the pin
  capacitances of the library read first, the slow one, at the fast corner
  too. The input capacitance of the fast library is about 15% higher (for
  example 0.00282 against 0.00245 pF at ``A`` of ``sg13g2_buf_2``), so the
  fast-corner slack of the flow's reports and of ``syn/pnr_check.sh`` rests
  on loads slightly below the fast library's. The clock-arrival check reads
  the fast libraries alone and is not affected.
* The address and enable nets of the check-record macros of pbd_ldpc fan out
  to every macro of the array through the SECDED wrapper's multiplexers, and
  rely on buffering. A register per macro group would add a read cycle to the
  decoder pipeline and has not been built.
* ``make pnr`` does not pass. With the composing port bounds, pbd_ctrl,
  pbd_mf, pbd_out, pbd_plan, pbd_demap and the parts pbd_rrec_cursor,
  pbd_track_loop, pbd_detect_lane and the five parts of pbd_estim other
  than pbd_estim_points pass every check (README,
  Layout). No unit laid out in parts has passed. The failures are listed
  below with their best figures.
* pbd_ingest failed slow-corner setup in both of its runs, by
  0.620 ns on ``raw_o`` (then driven through the read multiplexer of its
  FIFO) and, once ``raw_o`` was registered, by 0.290 ns on a path from
  ``rd_req_i`` through the 48-bit compare of its end count, on which the
  hold repair after global routing placed five delay cells of about 0.65 ns
  each. The hold repair pads the input because the clock reaches its flops
  up to 1.083 ns after the edge at the fast corner, against the 0.59 ns at
  which its inputs may change. A register on ``rd_req_i`` ahead of the
  compare would leave that path the whole period, and has not been built.
* pbd_ldpc, at its reduced size of 16 lanes, stopped in global routing in
  both of its runs (GRT-0116), with 6,106 overflowing edges at 40%
  utilization and 4,788 at 28%. The average routing use was 24%. The macro
  placer stacked 16 of the 22 macros in a column at the left edge with
  80 um channels, so the logic between them sits in a closed pocket and its
  nets cross macros, where no layer has a track (20% of the overflow). The
  pin placer put 1,206 of the 1,633 ports on the bottom edge, 469 of them
  under one Q-buffer macro, so their nets cross it (79%). A larger die
  moves the same arrangement. The mend is a macro placement script in the
  manner of ``syn/ingest_macros.tcl``, with pairs of macros facing each
  other across 180 um bands and the centre of the die kept open, and pin
  exclusions for the edges behind macros. It has not been run.
* pbd_detect stopped in global routing in both of its runs (GRT-0116). In
  the first, the macro placer packed ten of the eleven lanes against the
  edges with 80 um channels and the pin placer put 700 of the 1,534 ports
  behind lanes, which left 79,584 overflowing edges. In the second the lanes
  stand in the ring of ``syn/detect_macros.tcl`` and no port lies behind a
  lane (``syn/detect_pins.tcl``). Its overflow fell to 2,856 after ten
  congestion iterations, its best figure, and rose again to 3,842 at the
  end of the thirty. Nearly all of it lies between x = 1,200 and 2,100 um
  and y = 1,800 and 2,589 um, around the third lane of the north side and
  up to the top edge, where the ports of ``ctx_o`` meet the outputs of the
  lanes (``head_diff_re`` and ``head_diff_im``). Moving those ports to the
  open south edge, or widening that corner, is the likely mend, and has not
  been tried.
* pbd_rrec stopped in clock tree synthesis in its first run. The die was
  2,340 um square for its four cursor macros, clock tree synthesis balanced
  the flops against the slow internal clock delay of the cursors, and hold
  repair on the inputs that feed the ``job_o`` registers (-2.014 ns at the
  start) reached the limit of the repair at 8,232 buffers. Setup missed by
  3.133 ns into ``step_i`` of a cursor, on a path that is bound by wire.
  The floorplan and clock tree were changed since (Pawcatuck-BDM Design
  Description, section 7.9), and the flow's steps up to clock tree
  synthesis then left two ``step_i`` endpoints at -0.019 and -0.007 ns of
  setup slack. Global routing of that floorplan in the second run still
  overflowed after 81 congestion iterations, mostly with wires over the
  cursors, and the run did not reach its end. Trials outside the flow that
  moved the cursors in from the corners, with a ring of logic around them,
  and one that kept every cursor pin on the two faces toward the cross,
  all left more than 23,000 overflowing edges after ten congestion
  iterations, and missed setup by 3.06 to 4.90 ns after placement. The
  4 x 768 bits of ``hold_seg_o`` all meet in the one segment multiplexer of
  ``pbd_rrec_rmw``, and no arrangement of the four cursors tried gives those wires
  enough tracks. The likely mend is in the RTL, a chain in which each cursor
  merges its segment into that of its neighbour, so that only one segment
  crosses between two cursors. It has not been built.
* The part pbd_llr_buffer stopped in its first run in macro placement,
  which found no valid tiling for its 36 SRAM macros (MPL-0003). Its macros
  are now placed by ``syn/llr_buffer_macros.tcl`` on a fixed die
  (Pawcatuck-BDM Design Description, section 7.1). Its second run, with the
  part's own port bounds in every stage, passed placement and clock tree
  synthesis and was still in the timing repair after global routing at the
  end of the session, at a worst slack of -1.801 ns into the data inputs of
  the macros, so its timing may fail.
* The unit pbd_llr_store has not been laid out. A trial outside the flow
  stacked its two buffers between two columns of logic, on a provisional
  abstract of the part taken after its clock tree synthesis. The unit's own
  logic needs only about 85 um of column by area, but every LLR bit runs
  about 2,300 um from the pins of one buffer to those of the other, about
  1,030 wires in each column, and even columns of 480 um left more than
  30,500 overflowing edges after five congestion iterations. In that
  provisional model the part's ``rd_data_o`` and ``rd_uncorrectable_o``
  settle after the end of the period. A part with every pin on one side
  edge, so that the two buffers can face each other across one column, is
  the likely mend, and needs the part laid out again.
* The part pbd_track_input failed slow-corner setup in both of its runs. In
  the first it missed by 1.141 ns on ``ent_symbol_o``, then driven through
  the read multiplexer of its look-ahead queue, which is now registered
  (``REG_OUT`` of pbd_fifo). In the second it missed by 0.746 ns, its best
  figure, on the outputs that ``syn/ports/pbd_track_input.tcl`` leaves at
  the default bound of 3.125 ns: the known-symbol marks ``known_*_o``
  (settling at up to 3.95 ns), ``end_o``, ``sym_ready_o`` and ``take_o``
  (3.60 to 3.65 ns) and ``ent_ref_o`` and ``ent_kind_o`` (3.19 to 3.42 ns).
  The marks go straight into the tag registers of pbd_track_stats, so a
  per-port bound like that of ``known_valid_o`` fits them. The other five
  need their bounds taken from the logic of the unit and of pbd_track_loop,
  whose inputs ``ent_ref_i`` and ``ent_kind_i`` are given 3.6 and 3.4 ns,
  or a register. Neither has been done, so pbd_track has not been laid out.
* The unit flow of pbd_estim stops in synthesis, because slang does not
  connect the flat ports of the routed netlist of pbd_estim_timing to the
  unpacked array ports ``mag_i``, ``si_re_o`` and ``si_im_o`` of its RTL.
  Packed ports, with element 0 in the top word as the netlist has them,
  are the mend and have not been merged. A floorplan trial of the unit on
  abstracts taken after the parts' clock tree synthesis, with the six parts
  in two rows around a 300 um band, still left 30,873 overflowing edges
  after ten congestion iterations, most of them over pbd_estim_seg and
  pbd_estim_timing, whose 2,016 segment-sum pins lie in no order on all
  four faces of both parts. Pin constraints that put those pins in the same
  order on the faces that meet would need both parts laid out again.
* The part pbd_estim_points stopped in its first run of the current RTL in
  global routing with GRT-0183 (heap underflow during 3D maze routing), in
  the reroute after the antenna repair that follows global routing, with
  no overflow. Its antenna repair after global routing is now skipped
  (``syn/config.mk``), and the repair and check after detailed routing
  remain. Its second run was in detailed routing at the end of the session,
  so pbd_estim_points has no finished layout.
* The final reports of pbd_ctrl and pbd_out list 169 and 250 nets above the
  platform's fanout limit of 8, nearly all of them clock-tree leaf buffers
  driving up to 20 flip-flops. ``syn/pnr_check.sh`` does not read the fanout
  limit. No net exceeds its slew or capacitance limit, and the timing of
  these nets is included in the slack.
* Pin access of the standard cells took 17 minutes of the global-route step
  of each unit on a loaded machine (32 minutes in all for pbd_ctrl and 23
  for pbd_out). It runs again at the start of every round of the detailed
  router, 33 to 40 minutes for the first round and 13 to 15 minutes for
  each round after an antenna repair. The detailed router took about two
  hours of the 2.6 to 2.8 hours of each flow.
* After the buffer removal of its floorplan step, the flow lays out more
  than 40,000 cells, the most that one flow finishes within a session, in
  pbd_mf (43,494), pbd_track (46,956), pbd_llr_store (50,877 and 72 SRAM
  macros), pbd_rrec (62,124), pbd_detect (71,151) and pbd_estim (84,824).
  pbd_plan has 34,253 (Pawcatuck-BDM Design Description, section 7.4).
  pbd_ldpc is set up to be laid out with 16 lanes (section 7.7 of the
  same document) and even so keeps 47,987 instances, 22 of them SRAM
  macros, after the floorplan of its current RTL removes 58,828 buffers.
* The split of pbd_estim into six parts (Pawcatuck-BDM Design
  Description, section 7.4) was sized from the cell counts of ``make synth
  TOP=<module>`` less their buffers. The flow's synthesis of the unit with
  its parts as black boxes keeps 30,771 cells after buffer removal.
* pbd_track, pbd_rrec, pbd_estim, pbd_llr_store and pbd_detect are set up to
  be laid out in parts (``syn/blocks.mk``). The parts of the table in the
  README (Layout) have been laid out to their end, and no unit in parts
  has. ``make gate`` reads the routed netlist of each part that the unit's
  netlist instantiates and fails where one is missing. That way was run
  only on the missing case, so no unit in parts has passed a gate test.
  pbd_mf has no split set up, because it is one module. The layouts of the
  parts are build output, so the flow of a unit in parts runs after those
  of its parts in the same build folder, and the flows of the parts of
  pbd_estim took 73 to 155 minutes.
* ``make gate`` fails. It takes only routed netlists, and of the current
  RTL only pbd_ctrl, pbd_mf, pbd_out, pbd_plan and pbd_demap have one that
  passed its layout, on which the gate tests pass. The testbenches of
  pbd_track, pbd_detect, pbd_estim, pbd_rrec, pbd_llr_store and pbd_ldpc have run on
  synthesized netlists only (Pawcatuck-BDM Verification Plan, section 6.2),
  and that of pbd_estim passes flagged contexts only.
* ``make gate-top`` passes on the netlist of ``make synth`` of commit
  ``cb44853``, whose RTL is the current one. It checks reset and one
  top-level test (``top_wrap``) on a netlist without wire or cell delays,
  which is not the routed netlist of any unit.
* The link rule is proved on pbd_demap only, and its concurrent checker is
  bound into pbd_demap in the demap unit tests only. The other stages rely on
  the top-level scoreboard for order and exactly-once delivery.
* The slot queue is proved at a depth of 4 entries, not the 16 of the
  instance, and pbd_out at a ring of 4 entries with one-word payloads.
* A scrub write that meets a functional write of the same word cannot be aimed
  at from the ports of the instance. ``make run-top_scrub_meet`` reaches it
  by planting an error before scrub reads under traffic, in the two LLR
  buffers and the four decoder memories only. The sample buffer is not
  reached, and its case rests on ``make run-common_ecc_ram``.
* ``.ci/run`` on two cores passed in 46 minutes on commit ``d6adfd3``, as
  one run (Pawcatuck-BDM Verification Plan, section 8.3). The bound of 30
  minutes on eight cores has not been measured on this commit. The
  processor time of ``make test`` against commit ``0abfb11`` was measured
  under unequal load, and the 80% aim holds only on the correction given in
  section 8.4 of the same plan.
* The merged coverage report of a complete ``make test`` on the two-instance
  top-level binary has not been compared with the one of the earlier
  one-instance binary. The random initial state of instance 0 differs between
  the two builds, and one test changed 61 hit lines and 41 hit branches of
  ``rtl/`` in both directions. The complete report on the current RTL gives
  95.6% of lines and 96.4% of branches, against 95.6% and 96.5% on the RTL
  before this change and the RTL changes made with it.

4 Design limitations
====================

The limitations below are known in the design as it stands.

* The reported Es/N0 levels off at the floor of the interpolator and the
  33-tap filter, which is set by the roll-off and the timing offset of the
  burst and, at roll-offs 0.05 and 0.1, by its carrier offset. Section 4.5 of
  the interface specification bounds ``esn0`` up to the limit of each set
  and the report above that by the floor rho_i of the set. A report within a
  few dB of rho_i therefore tells the adaptive coding controller only that
  the Es/N0 is at least that high, less the bound. At 15 dB a floor at the
  rho_i of roll-off 0.05 lowers the report by 0.41 dB.
* The Es/N0 campaigns at roll-offs 0.05, 0.1 and 0.2
  (``make run-target_esn0_full_r005``, ``_r010`` and ``_r020``) and the full
  16APSK loss campaign at roll-off 0.05 (``make
  run-target_loss_apsk_full_r005``) are defined in ``make targets-full`` but
  have not been run. ``make test`` measures the Es/N0 bias and the 16APSK
  loss at roll-offs 0.05 and 0.35 in reduced form only.
* The rho_i of section 4.5 of the interface specification rest on ``make
  run-esn0_edge`` at seeds 1 to 3, which runs outside ``make test`` (Target
  Campaigns, section 4). At set 0 the lowest report of those seeds lies
  1.15 dB above rho_i. On the same
  plans the float receiver reports floors below the RTL's at every roll-off
  and carrier offset, for a cause that has not been traced.
* The timing and drift estimates of pbd_estim meet the bounds of section
  4.5 of the interface specification in ``make run-estim_accuracy`` and
  ``make run-estim_bounds``, but their RMS error is up to 1.40 Cramér-Rao
  deviations (section 1). The on-time step uses on-time samples only at
  roll-offs 0.05 and 0.1, and these carry less of the timing information
  than the bound counts as the roll-off grows. At roll-offs 0.2 and 0.35
  the step also uses the points half a symbol off time that lie at least
  three symbols from the data. The 16 symbols of the unique word limit the
  drift at high Es/N0, because the data symbols ahead of it still reach its
  points through the interpolation error and the intersymbol interference
  of the 33-tap filter. On bursts below about 1,000 symbols the drift
  deviation behind the bound is itself large (309 in 2^-22 at N = 300,
  P = 64 and 15 dB, against 210 for 50 ppm), so such bursts do not resolve
  50 ppm, and the interpolator follows a line through two noisy timings.
* ``top_bounds_sweep`` passes at its default seed, but at seeds 2 to 60
  (the binary and plusargs of ``make run-top_bounds_sweep SEED=n``) seven of
  the 59 runs found one report each beyond the bound that the reference
  model checks, which is stricter than section 4.5 of the Pawcatuck-BDM
  Interface Specification (Pawcatuck-BDM Verification Plan, section 3.1).
  Those of seeds 33 and 54 were ``freq`` reports of bursts whose threshold
  48 D^2 / P^3 lies within 0.03 dB of 20 dB, and both pass on the current
  RTL. The sweep has not been repeated over the other seeds since the
  postamble gate changed. The five other cases are listed below with the
  largest error that the model accepts (Checked) and the one that section
  4.5 allows (Allowed). For ``esn0``, in Q7.8, the two columns give the
  lowest report accepted.

  ==== === === ========== ===== === ====== ======== ===== ===== ===== ====== ====== ===== ======= =======
  Seed Tag Set Modulation N     P   Pilots Es/N0    tau   freq  drift Field  Sent   Got   Checked Allowed
  ==== === === ========== ===== === ====== ======== ===== ===== ===== ====== ====== ===== ======= =======
  20   41  1   pi/2-BPSK  783   128 on     28.57 dB -318  1215  25    timing -318   -315  2.8     3.4
  31   24  0   pi/2-BPSK  2,654 128 off    30.21 dB -2003 168   206   freq   168    164   3.7     6.7
  37   19  0   16APSK     534   64  on     32.85 dB -1364 -1299 -23   esn0   8410   6593  6678.8  5694.6
  39   73  2   16APSK     1,860 32  off    31.40 dB 1747  1288  26    freq   1288   1309  20.0    30.3
  50   11  0   pi/2-BPSK  838   64  on     31.31 dB -1994 -1289 -204  esn0   8016   6516  6564.4  5665.7
  ==== === === ========== ===== === ====== ======== ===== ===== ===== ====== ====== ===== ======= =======

  All five bursts lie at 28.6 to 32.9 dB, where the floor rho_i of section
  4.5 enters every bound, and every report is within its bound of section
  4.5. The ``esn0`` reports of seeds 37 and 50 are bursts of set 0 near a
  carrier offset of -2%, where the floor of roll-off 0.05 lies below the
  30 dB that the model takes.
* The estimation budget of pbd_estim is met from the end of its preamble
  read (at most 1,186 cycles with P = 128 and 1,127 with P = 32, ``make
  run-estim_unit``, waits behind the burst read of a short slot before
  included). At
  8 Msym/s the postamble of a short burst can be written before that read
  ends, and the time from the postamble's arrival then also holds the search
  of pbd_detect (at most 1,055 cycles after the window, ``make
  run-detect_unit``) and the preamble read of 2P + 1 filtered samples at one
  per two cycles. With the search at that maximum, a burst with P = 128 and
  fewer than about P + 95 symbols gets its estimate more than 1,500 cycles
  after its postamble, and the shortest bursts about 2,350 cycles after it.
  These figures are worked out from the unit measurements, and have not
  been measured at the top level. The overlap of a short
  burst read with the estimate of the next slot keeps such bursts at the
  slot rate all the same (``make run-top_b2b_p128``).
* A first version of ``top_out_budget`` sent 16APSK bursts of N = 800 with
  P = 32, pilots off and A = 2,300 at 15 dB. Of the eight such bursts, tag 10
  (seed 1) decoded BAD after 20 iterations with all 16 unique-word symbols in
  error, where the model expects GOOD. The test now uses pilots on and
  P = 64 to measure pbd_out alone, and the case is of the kind that
  ``top_pilots_off`` covers.
* The timing tables of pbd_estim (ratio, pulse slopes and interpolator
  bias) hold for the root-raised-cosine coefficient sets of section 3.3 of
  the interface specification. Other coefficients in a set bias the timing
  and drift estimates.
* The shared anchor CORDIC of pbd_track relies on anchors at least 16 symbols
  apart, which the assertion ``anchor_spacing`` checks in every test.
* No unit test reaches a flush that meets a next slot of pbd_track whose stream
  was dropped in its preamble. The context then keeps the drop reason, which
  was checked by reading the RTL only.
* pbd_track issues a symbol only in the first cycle of a four-cycle frame of
  its loop, so the first symbol of a slot can wait up to three cycles. The
  budget of section 5 of the Pawcatuck-BDM Design Description is met on every
  stream of ``make run-track_pilots`` with this wait.
* The SRAM macros' BIST ports are tied off, so the macros have no memory test
  access.
* The SRAM macros do not resolve a read and a write of the same row in one
  cycle, while the behavioural arrays of simulation return the old word.
  pbd_ram_1r1w asserts that no such meeting reaches an array mapped to
  macros, in every test, and the scrub of the SECDED wrappers waits for a
  cycle without a functional access to its word. The assertion covers the
  tests that ran, not every reachable state.
* The acquisition gains of the phase loop in bursts without pilots do not
  pull in every residual within the bound of ``freq`` at P = 32 on 16APSK.
  ``make run-track_pullin`` (1,000-symbol bursts, reset gains, two bursts of
  either sign per step) measured the ranges below in 2^-16 cycle per
  symbol, the largest residual with every burst in lock and the bound of
  section 4.5 of the interface specification.

  ================ ======== ============== ======
  Constellation    Es/N0    In lock up to  Bound
  ================ ======== ============== ======
  pi/2-BPSK        9.9 dB   340 (all)      227
  QPSK             12.4 dB  256 (all)      170
  8PSK             19.4 dB  115 (all)      77
  16APSK           19.9 dB  72             72
  16APSK           15.0 dB  63             127
  ================ ======== ============== ======

  "All" means that every step of the sweep, up to 1.5 times the bound, held
  lock. A symbol-level model of the loop with its four-symbol delay, run
  outside ``make test``, showed the same limit for 16APSK at 15 dB, and none
  of the six acquisition schedules tried in it held every burst in lock at
  the bound. Starting 8PSK and 16APSK at a natural
  frequency of 1/16 and halving it every 128 symbols kept 7 of 12 model
  bursts in lock at the bound, but in the RTL it lost tag 1 of
  ``top_phase`` (seed 1, residual 28) and a 16APSK burst of
  ``top_pilots_off`` at 5.8 dB, so it was not kept. A probe run of the
  instance outside ``make test``, on 32 random bursts without pilots (two
  per constellation and preamble length, 293 to 3,199 symbols, carrier
  offsets up to 2%, at 6, 7, 12 and 16 dB for pi/2-BPSK, QPSK, 8PSK and
  16APSK, loop gains 0x0400 and 0x0010), decoded all 32 GOOD.
  ``make run-track_pullin_long`` holds lock over the whole sweep for 16APSK
  at 15 dB with P = 64, 96 and 128 (up to 68, 38 and 25 against bounds of
  45, 25 and 17).
* The phase loop of 16APSK without pilots below 13 dB, which starts its
  acquisition schedule late at P = 64 to 128 (Pawcatuck-BDM Design
  Description, section 3.7), does not settle residuals of one Cramér-Rao
  deviation of the preamble estimate or more within the first 256 data
  symbols. At P = 128 the worst 64-symbol mean phase error after them was
  25 to 45 degrees at one deviation and 56 to 79 at two at 5.8 dB, and 17 to
  21 and 33 to 45 degrees at 10 dB, against 7.5 degrees for lock in
  ``make run-track_pullin``. The first stage slips there even without a
  residual. These figures come from probes outside ``make test``, no test
  sweeps the residual of 16APSK below 13 dB, and whether such bursts still
  decode has been measured only on the bursts of ``make run-top_pilots_off``.
* The float 10% points of the pilots-off codes that ``top_pilots_off`` sends
  3 dB above were measured with an earlier floating-point receiver. With the
  present receiver, probes at the listed points of the 16APSK codes failed
  5 of 16 bursts with P = 96 (9.3 dB) and 5 and 7 of two sets of 16 with
  P = 128 (2.8 dB), so the margin of the test is smaller than 3 dB for
  these two codes. The points have not been measured again.
* The preamble frequency estimate of pbd_estim combines segment phases,
  not symbols, and its standard deviation at high Es/N0 is 1.02 to 1.03
  times the Cramér-Rao bound. At P = 32 and 15 dB its RMS error is 28.78 in
  2^-16, 1.065 times that of the floating-point receiver (27.03) over the
  same 57 bursts and 1.15 times the bound of 25.1 (``make
  run-estim_unit``). On the 11 P = 32 bursts of the unit test's main draw
  alone the ratio to the receiver is 1.12, so a check on that draw alone
  would fail by chance.
* pbd_ldpc rebuilds the values of one LLR row at a time (section 9.5.1 of the
  Pawcatuck-BDM Interface Specification). An uncorrectable word in another
  row, found before the layer of the first comes round again, is replaced at
  its read only, and the decoder goes on subtracting messages from its lanes
  that their values no longer hold. No test reaches two uncorrectable LLR
  words in one decode.
* No test reaches an uncorrectable LLR word in a read of the final syndrome
  pass or of the payload collection of pbd_ldpc, where its lanes give hard
  decisions of 0. The ldpc_sweep cases and top_ecc place it in decode reads.
* In top_ecc_ldpc a double-bit error in the first shift table entry makes that
  edge's shift read as zero for the whole decode, and the slot decodes BAD at
  15 dB after 32 iterations, with 33 uncorrectable reads counted. A single-bit
  error in the same entry is counted 32 times. The specification allows both,
  and the difference of one read has not been explained from the ports.
* pbd_ldpc keeps its reduced shift table from one block job to the next while
  the code stays the same. A double-bit error that strikes the table between
  two such jobs is therefore read by the next job, which decodes with that
  entry read as zero and is flagged, where a table filled for every job would
  have overwritten it. Any error that a decode reads empties the table, so
  the job after fills it again (``make run-ldpc_table``, ``make
  run-top_ecc_ldpc``).
* A drop that arrives in the cycle in which pbd_ldpc takes a job of the same
  slot stops that job from decoding. Only ``ldpc_store_take`` reaches that
  cycle, on pbd_ldpc with pbd_llr_store alone. The other decoder tests mark
  the waiting job flushed, which the store no longer does in that cycle.
* pbd_ingest holds four forward jumps. After a fifth within one buffer length,
  a slot that starts below the end of the oldest jump is dropped with GAP even
  where its reads meet no skipped counter (section 2.2 of the interface
  specification). The reference model accepts such a GAP drop, but whether
  the slot's later reads started below the floor is not visible at the ports.
* The reference model expects a GAP drop for every gap or skipped counter
  from the window start of a slot to ``slot end + 32``, while a slot is
  dropped only where it reads one. A slot that is not detected reads only its
  search window, and a detected slot need not read the last samples of its
  span. The read span of section 5.1 of the interface specification ends at
  ``slot end + 34``, because a slot detected late in its window reads
  ``slot end + 32`` and ``slot end + 33`` as well. The model expects no drop
  for a gap at those two counters, which drops such a slot with GAP. The gap
  placements of top_gap and top_skip were read and lie inside the reads of
  the slots they drop, so no test meets either difference.
* Section 7.2 of the interface specification gives ``peak`` and ``second``
  within about 2^-12 of the quotients of the definition. detect_unit allows
  an error of 64 LSB (2^-10) plus 1% of the expected value for ``peak`` and
  plus 2% for ``second``, so no test holds them to that precision.
* pbd_rrec handles one code block at a time, so the clear of the next block
  cannot overlap a push that waits on a full decoder queue, and every block
  boundary holds the beats for about 80 cycles of clear and cursor set-up.
  A slot of nine blocks in 3,900 16APSK symbols takes 1.164 cycles per
  symbol from its first to its last beat (``make run-rrec_blocks``), within
  the budget of 4.
* The decoder queue of pbd_llr_store holds four items. Three items without a
  buffer (slot-end items of slots without data, or the flushed block job and
  slot-end item of a dropped or flushed slot) behind a running decode fill
  it, and pbd_rrec then waits to push the next item although a buffer is
  free. This follows from the queue depth and has no test.
* pbd_rrec learns of a drop on ``drop_i`` only while it holds the slot or in
  the cycle it takes the context. A drop while the slot is still in
  pbd_track or pbd_demap reaches it only on the dropped last beat, so blocks
  completed before that beat are pushed unflushed and decoded, and only the
  report says DROPPED. This follows from reading the RTL and has no test.
* pbd_llr_store marks a block job that is pushed in the cycle of a drop of
  its slot. pbd_rrec already marks such a job itself, so this path is reached
  only by the llr_store proof and by ``ldpc_store_take``, whose rate-recovery
  side pushes the job unmarked.
* An item that pbd_ldpc takes from pbd_llr_store in the cycle of a drop of
  its slot or of a flush start leaves unmarked, and a block job taken with
  its buffer in the drop cycle hands the buffer to pbd_ldpc (Pawcatuck-BDM
  Design Description, section 3.9). The llr_store proof reaches both cases
  and proves buffer ownership across them, with the decoder side left free.
  ``ldpc_store_take`` runs both cases on pbd_llr_store with pbd_ldpc, and
  there pbd_ldpc decodes neither job, releases the buffer of the one taken
  in the drop cycle one cycle after the take and releases none taken in a
  flush start. No top-level test reaches either case. A copy of the tree
  that printed each case ran the 24 rate-recovery tests and
  ``top_mcb_drop``, ``top_mcb_flush``, ``top_mcb_overload``, ``top_flush``,
  ``top_flush_random``, ``top_overflow_mid`` and ``top_scrub_meet`` without
  printing one.
* A drop or flush can change the reason of a context that pbd_plan or
  pbd_detect is already offering on its output. The sequence number and the
  descriptor stay stable. pbd_ldpc finishes a context it is already offering
  when a flush starts, payload included.
* The budget check of ``make run-detect_unit`` compares only the slots with
  P = 128 against 2,000 cycles. Every preamble length measures at most 1,055
  cycles.
* The timing estimate of the floating-point receiver is no reference at
  high Es/N0. ``float_rx.py --accuracy``, with each coefficient set taken
  with its own bursts, finds ``timing`` beyond its bound on 1 of the 14
  bursts of ``top_freq_gate`` (seed 1, -4.5 for 3.0 allowed) and on 5 of
  the 27 bursts of ``top_timing_bounds`` (seed 1, 3.4 to 5.5 for 2.3 to
  4.4 allowed). Its ``freq`` meets every bound on both.
* The floating-point receiver starts the acquisition schedule of 16APSK
  without pilots late when its preamble Es/N0 is below 13 dB, and it takes
  that Es/N0 from 8-symbol blocks before the carrier offset is removed.
  pbd_track takes its noise variance from symbols that pbd_estim has already
  derotated. By reasoning, a carrier offset of 1% of the symbol rate lowers
  the receiver's estimate by about 1.8 dB at 13 dB, so near 13 dB the
  receiver can start late where the design does not. This has not been
  measured.
* The reference model starts its shadow set and both banks from the
  testbench's default settings, not from the reset values of section 3.2 of
  the Pawcatuck-BDM Interface Specification. Every test writes the whole
  shadow set and commits it before the first slot, so no check depends on
  this, and a test that runs on the reset values writes them.
* The rate check of section 6.5 of the Pawcatuck-BDM Interface Specification
  refuses some codes that would decode. In ``rate_sweep.py --width 1``
  every lifting size still decoded noiselessly with E_0 at least
  1.3 Zc below the cap (K' + 2 Zc), so a tighter rule would need a cap per
  lifting size or a new exhaustive sweep below the present one. The 8PSK
  burst of five base-graph-1 blocks that ``top_mcb_basic`` and
  ``top_mcb_high_esn0`` carried before the cap is such a code. It is now
  refused, so both tests carry other codes and that case is no longer
  decoded. The RTL decodes every code at the cap that
  ``top_rate_cap_decode`` sends, down to A = 6 at Zc = 5 in a QPSK burst
  of N = 68.
* pbd_ingest ignores a cancel that comes in the same cycle as the handshake
  of its read request, so that read would run to its end and its samples be
  thrown away. No unit sends such a cancel now, because the registered
  cancels of pbd_detect and pbd_estim leave one cycle after the handshake at
  the earliest, and no test sends one to pbd_ingest at the top level.
* No test of ``make test`` reaches pbd_demap holding a context in its abort
  state while it waits for the flush end, so the cover property of that
  case was taken out of pbd_demap and the case is checked only by the
  assertion ``flush_wait_marked`` should it occur. pbd_track keeps the same
  cover.
* Section 9.4 of the Pawcatuck-BDM Interface Specification does not say
  whether a stage whose samples are written but wait in the shared filter
  queue behind a beat of another stage makes progress. pbd_detect counts
  every sample written as progress while it waits so (Pawcatuck-BDM Design
  Description, section 3.1), and the specification has not been changed to
  state it.
* The SRAM timing views of the fast corner are characterized at -55 C,
  while the standard cells and the documents use -40 C. This concerns only
  the units with macros, such as pbd_ingest.

5 Mutants
=========

``make mutants`` runs the 54 faults of ``dv/mutants/mutants.tsv`` in CI and
prints the count of each kind. Rows 1 to 33 are the first draw and its
replacements, rows 40 to 51 were drawn on the lines of the
multi-code-block feature, and rows 52 to 63 were chosen by hand on the early
stop and the in-flight ECC track of pbd_ldpc. Of rows 1 to 51, 33 are
killed, mutants 15, 19, 21, 22, 41, 42 and 43 are proved equivalent, and
mutants 7 and 18 are waived, each with its reason. All 12 of rows 52 to 63
are killed, in a run of those rows alone. The rows that changed after the
first draw and the state of each survivor are given in section 6 of the
Pawcatuck-BDM Verification Plan. The limits of these figures are listed
below.

* ``make mutants-equiv`` was run again on the RTL of commit ``ec041a2``
  and proved mutants 19, 22, 41 and 42 equivalent on it, with mutants 15
  and 21. The proof of mutant 43 and the controls did not end within the 40
  minutes that run was given. Mutant 43 and control c3 were run again
  alone on the RTL with the registered outputs of pbd_llr_store, where
  mutant 43 was proved equivalent in 43 minutes (Pawcatuck-BDM Verification
  Plan, section 6).
* The proof of mutant 43 holds for the way Yosys reads the select one past
  the queue. Its reader gives the extra pass of the drop-return loop an
  unknown condition, and Yosys then drops the write of that pass, which is
  what the language prescribes for an ``if`` whose condition is unknown.
  Verilator drops the same pass when it compiles the mutant. A tool that
  took the unknown as 1 could hand a buffer back to rate recovery in any
  cycle, so the proof does not cover such a reading.
* The setup of mutant 43 and its control c3 read the SG13G2 two-port SRAM
  Liberty views under ``PDK_ROOT``, as ``make elab`` does, and fail without
  them.
* The old text of row 43 stands on five loops of pbd_llr_store. When the
  recorded line no longer holds it, ``make mutants`` and
  ``make mutants-equiv`` take the nearest line with that text, so an edit
  that moves the drop-return loop by 32 lines or more can put the fault on
  the queue update loop above it or the assertion loop below it. Row 43's
  line number must then follow the edit.
* ``make mutants-equiv`` is not a CI step. Its ten older setups took 55
  minutes with 2 eqy jobs beside a CI run, which the two-core CI run cannot
  hold beside ``make test`` within its bound. The proofs therefore do not
  rerun when the RTL changes, and a proof can go stale unseen until the
  target is run again. Section 6 of the Pawcatuck-BDM Verification Plan
  gives the RTL on which each setup last ran.
* The original faults of rows 14 and 17 still survive track_mods, the test
  of their first draw (run on a copy of the tree with the two rows alone).
  The rows name track_ctx_hold and track_mute, which were written to kill
  them and do.
* Mutant 33 is killed by a second pbd_estim_rot in the estim_unit
  testbench, whose clear input is tied low. pbd_estim asserts that clear on
  the first edge after reset, so inside the block the fault reaches no
  output.
* Mutants 7 and 18 take both waivers, so a new survivor needs a test, a
  proof, or an entry in ``dv/known_failures.txt`` with its reason here.
* Rows 52 to 63 were chosen by hand and not drawn by the script, so they
  are not part of the drawn set of the requirements.
* Mutants 52 and 53 are killed only through the assertion
  ``collected_rows_in_snapshot`` of ``pbd_ldpc_stop``. Built without
  assertions, both pass ``ldpc_stop``, because no block of the suite has a
  payload bit that the iteration after the stop changes in the column read
  at the stop or one cycle later. A payload fault of that kind would be
  seen by the testbench only through that assertion.
* Rows 47 and 48 change checking logic, not design logic. Row 48 is the
  second line of an assertion in pbd_out, because the draw skips only lines
  that begin with ``assert``, and ``out_unit`` kills it through that
  assertion (``a_report_tag``). Row 47 changes a register of the slot-order
  checks of pbd_llr_store, which feeds only assertions, and ``rrec_mix``
  kills it through ``block_of_next_slot``.
* The pbd_ldpc testbench hands flushed block jobs (``ldpc_blocks``,
  ``ldpc_drop``) and block jobs marked by a drop with their buffers, while
  the LLR store always hands such jobs over without one (assertions
  ``flushed_unbuffered`` and ``drop_marks_head``). Those runs exercise a
  form that the store never sends. Only ``ldpc_sweep`` and ``ldpc_flush``
  send the form that the store sends.
* Yosys reported 64 undriven bits on the read multiplexer of
  ``corr_mag_q`` in pbd_estim_solve when the former eqy setup of mutant 33
  flattened pbd_estim with the solver units as black boxes. The bits were
  the same in both trees. ``make elab`` reads the whole design and does not
  report them, and the cause has not been looked at.

6 Out of scope
==============

The features below are outside this release candidate, each for the reason
given.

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

``make coverage`` on the complete ``make test`` of ``.ci/run`` at commit
``b29a3a4`` gave 95.6% of lines (8,704 of 9,102) and 96.4% of branches
(5,591 of 5,801) against the limit of 90%, with no code exclusion, and every
cover bin of the verification plan that is not excluded was hit. The 16
lifting-size bins that no supported code can select are excluded in section
5.1 of the Pawcatuck-BDM Verification Plan. The two failing tests of
section 1 left no database. The limits of
the cover points are listed below.

* The watchdog that started a flush is not visible at the ports, so the Flush
  point crosses the cause with the stage group of the abandoned slot rather
  than naming each watchdog. The Report ring bin for a ring freed in the cycle
  of a check is approximated from the ports.
* The ECC cover point counts the report flags only, not each RAM, and the
  Superframe change point has no bin for a change held for a busy bank.
* The transition cross is closed by the three seeds of the random reset
  regression together with ``top_reject``, which sets up 8PSK-BG1 to
  BPSK-BG1 with outcome REJECTED on instance 0 in every run. That bin was
  left unhit by the three seeds once the LLR buffer clear became shorter.
* The Code blocks and Block split points joined ``make coverage`` after that
  run. The databases of ``top_mcb_basic`` and ``top_target_throughput`` hit
  every Code blocks bin from C = 2 up that is not excluded. No complete run
  has read the Block split bins yet, because ``top_mcb_flush`` failed until
  the flush end was fixed and ``top_mcb_overload`` was not run with the new
  monitor. The
  database of ``top_mcb_drop`` alone hits the drop bins of rate recovery and
  of the decoder queue. In ``top_mcb_overload`` (seed 1) all seven drops, of
  bursts 9, 14 and so on to 39, came with block 0 at pbd_out, block 1 in the
  decoder and block 2 in rate recovery, as its cover monitor logs, so that
  test never reaches the decoder queue.
* The rate check of the acceptance checks refuses every base-graph-1 code of
  five 8PSK blocks in a 4,096-symbol burst, which needs K' / E_r of 0.94 or
  more, so ``top_mcb_basic`` no longer sends one and the Code blocks bin
  ``C5_x_8PSK_x_bg1`` cannot be hit. The bin is not yet in the exclusions of
  section 5.1 of the Pawcatuck-BDM Verification Plan, so ``make coverage``
  will report it unhit until the exclusion list is reviewed.
* Top-level coverage has no GOOD decode at base graph 1 with Zc = 104,
  because the test generator's encoder does not produce that code, and
  ``top_cover`` hits the bin with a slot made BAD on purpose.
