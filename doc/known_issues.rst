..
   ============================================================================
   known_issues.rst : open issues, missing features and failing tests
   ============================================================================

######################################
Pawcatuck-BDM Known Issues
######################################

1 Open issues
=============

The open issues are listed below, each with its reason.

* SRAM macro mapping is not done, so every build, synthesis included, uses the
  behavioural arrays of the RAM wrappers. The macro wrappers for IHP SG13G2
  have not been written.
* The coverage, formal, mutants, synth and pnr targets are not yet built.
  They need every unit running at the top level.
* The four requirement targets (implementation loss, detection, throughput and
  Es/N0 accuracy) are not yet measured. The top-level tests that measure them
  are not yet written.
* Most unit and top-level tests of the Pawcatuck-BDM Verification Plan are
  still planned. Only the common-block tests and the pbd_plan unit test are
  written.

2 Out of scope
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
