..
   ============================================================================
   design.rst : microarchitecture and cycle budgets
   ============================================================================

####################################
Pawcatuck-BDM Design Description
####################################

1 Design
========

One instance contains eleven first-level units and the LLR store between
rate recovery and the decoder. Samples are written into the sample buffer by
pbd_ingest. Each burst is read out of the buffer twice through the matched
filter. The first pass finds the burst and estimates its timing, frequency and
phase, and the second pass demodulates it. Rate recovery fills one of two LLR
buffers while the decoder works in place in the other, and pbd_out writes the
payload and the report.

The data path is shown below.

.. code-block:: text

   s_axis --> pbd_ingest --> pbd_mf --+--> pbd_detect --+
              (sample buffer)         |                 |
                 ^                    +--> pbd_estim <--+
                 |                           |
                 +-- tagged read requests    v
                     from detect, estim   pbd_track --> pbd_demap --> pbd_rrec
                                                                         |
   m_axi AR/R --> pbd_plan (slot contexts in ring order)       pbd_llr_store (2 buffers)
                                                                         |
   s_axil <--> pbd_ctrl --> irq_o                                    pbd_ldpc
                                                                         |
   m_axi AW/W/B <-- pbd_out <--------------------------------------------+

The ports, registers, formats and rules seen from outside are defined in the
Pawcatuck-BDM Interface Specification. This document describes how the units
meet them.

2 Slot flow
===========

A slot context (``pbd_ctx_t``) carries the descriptor, the derived code
parameters, the epoch, the reason so far, the ECC flags and the measurements
each stage adds. Each stage-to-stage link carries, per slot, the context ahead
of the first data beat and exactly one last beat. A context flagged as
carrying no data has no data beats. Results that a stage knows only at the end
of a slot, such as the Es/N0 estimate, ride on the last beat (``pbd_end_t``).
A stage with nothing to do for a slot passes the context on without data.
No stage reorders, drops or duplicates contexts.

Sample reads are requests (``pbd_rd_req_t``) of a tag, a start counter and a
length in filtered outputs. The tag names the epoch, the slot, the pass and
the request. pbd_ingest reads the raw samples from 16 before the start to 16
after the end, and pbd_mf emits exactly the requested number of outputs, each
tagged with the counter it is centred on. Requests are served in chunks of 64
outputs. A chunk is served only once the write counter has passed its last raw
sample, and the round robin between the two requesters skips a requester whose
next chunk is not ready. A requester cancels by pulsing its cancel line with
the tag, and pbd_ingest then ends the request with one beat marked cancel.
Every requester discards each beat whose tag is not that of its open request.
A slot dropped while its data moves is marked on its context and on its last
beat, and every later stage ends it there.

3 Units
=======

3.1 pbd_ctrl
------------

pbd_ctrl holds the AXI4-Lite registers, the two shadow banks and the epoch,
the per-stage watchdogs, the flush sequencer, the scrub tick and the
interrupt. At a superframe change pbd_plan raises ``sf_req`` with the new
number, and pbd_ctrl copies either the pending set or the bank in use into the
other bank, flips the epoch and acknowledges. It counts the slots issued and
retired per epoch so that a copy never overwrites a bank that slots still
read. The flush sequencer asserts ``flush.start`` for one cycle and holds
``flush.active`` until the data path reports idle.

3.2 pbd_plan
------------

pbd_plan is the AXI4 read manager on the descriptor ring. It fetches up to
eight descriptors per burst while the 16-entry slot queue has room, checks
fetch response and parity, then support, lateness and order against the
previous accepted entry, and derives the code parameters. The derivation uses
a small table of lifting sizes and fixed-point compares, with no divider. A
queued slot is released to pbd_detect once the write counter has reached its
window start. pbd_plan drives the first protect pointer, for queued slots.

3.3 pbd_ingest
--------------

pbd_ingest accepts one sample per cycle, checks counter continuity, and writes
the SECDED sample buffer, which is split into two banks of even and odd
counters so that one write and one read can proceed in the same cycle. It
serves the tagged read requests of pbd_detect and pbd_estim in round robin,
marks samples that follow a gap, and compares the write counter with the
protect pointers of pbd_plan, pbd_detect and pbd_estim to drop the oldest slot
before its samples are overwritten.

3.4 pbd_mf
----------

pbd_mf is a root-raised-cosine filter of 33 symmetric taps at two samples per
symbol. Symmetric pairs are added before the 17 multiplies. The coefficient
set comes from the bank of the slot's epoch. The filter keeps one delay line
per requester, so interleaved chunks of the two requesters never mix, and
each request carries its own warm-up samples. Outputs keep the tag of the
request.

3.5 pbd_detect
--------------

pbd_detect waits for the whole search window and evaluates the 33
half-symbol hypotheses by differential correlation of 8-symbol coherent
segments. For each hypothesis it accumulates the segment products and the
window energy, and compares the normalized metric with the threshold of the
slot's preamble length by cross-multiplication. It keeps the peak, the best
second peak at least two symbols away, and the phase of the segment products
at the peak for the coarse frequency. It drives the protect pointer for the
slot it holds.

3.6 pbd_estim
-------------

pbd_estim reads the preamble and postamble at the detected timing and
estimates fractional timing with drift, frequency and phase, data-aided and
feedforward. Frequency comes from the whole preamble. The postamble phase
refines it only when the error bound of the preamble estimate keeps the phase
branch across the burst unambiguous. It then reads the whole burst and streams
it through a cubic Farrow interpolator to one sample per symbol and a CORDIC
derotator (``pbd_cordic_rot``). It drives the protect pointer until its second
pass has read the last sample.

3.7 pbd_track
-------------

pbd_track estimates amplitude and noise variance from the preamble before the
first data symbol leaves. It applies pilot-aided phase interpolation with one
pilot period of look-ahead and a decision-directed second-order loop, which
alone tracks when pilots are off. Es/N0 is computed data-aided over preamble,
pilots and postamble, with signal power estimated block by block, and
converted to dB through a logarithm table. The unique word is checked symbol
by symbol against the known sequence.

3.8 pbd_demap
-------------

pbd_demap computes max-log LLRs for the four constellations, scales them by
the inverse noise variance from a reciprocal table and by the LLR scale
register, and saturates them to 6 bits. It emits up to four LLRs per beat.

3.9 pbd_rrec and pbd_llr_store
------------------------------

pbd_rrec waits for a free LLR buffer, clears it with filler positions set to
the largest positive value, and then deinterleaves with one write cursor per
interleaver row. Each cursor assembles a row segment and adds it into the
buffer row with a saturating read-modify-write, which also accumulates
repeated bits. A read-modify-write of a row whose previous update is still in
flight takes the pending sum by forwarding. pbd_rrec sets ``llr_zero`` on the
context when every channel LLR of the slot was zero.

pbd_llr_store holds the two buffers and their owner bits. Ownership passes to
the decoder with the job pushed into its two-entry input queue, and passes
back on a release from pbd_ldpc or pbd_rrec. A flush returns both buffers in
one cycle. Accesses from the non-owner are blocked and trip an assertion.

3.10 pbd_ldpc
-------------

pbd_ldpc is a 128-lane row-layered normalized min-sum decoder that processes
one circulant per cycle. APP values live in the owned LLR buffer and the
compressed check messages in a SECDED check memory. Shift values for both
base graphs and all eight lifting sets come from a generated ROM and are
reduced modulo Zc by a sequential circuit before the decode starts. Layers are
pipelined, and a column scoreboard stalls a layer that would read a column
whose previous write is still pending. The column order within a layer comes
from the ROM and is chosen to shorten stalls. The decoder stops early on a
zero syndrome, reports the syndrome of the final hard decisions and checks
CRC24A on them.

3.11 pbd_out
------------

pbd_out is the AXI4 write manager with up to four bursts outstanding. For each
slot in order it writes the payload, waits for every response, writes the
report, waits again, and then advances the producer index and signals the
report event. CRC24A is computed again on the words leaving the payload
staging buffer, which has no ECC. pbd_out keeps the statistics counters.

4 Memories
==========

Every RAM is a SECDED wrapper (``pbd_ecc_ram_1r1w`` or ``pbd_ecc_ram_sp``)
with at most 64 data bits per code word around a plain array
(``pbd_ram_1r1w`` or ``pbd_ram_sp``). The wrapper clears the array with valid
check bits after reset, corrects single-bit errors, flags double-bit errors,
and scrubs one word per scrub tick. Its read latency is two cycles, the second
for the ECC check. Arrays above 4,096 bits are meant to map to IHP SG13G2
SRAM macros in synthesis. Smaller arrays are flip-flops without ECC.

The RAMs are listed below.

=================== ============== ========================================= ===========================
Memory              Unit           Organization                              Ports
=================== ============== ========================================= ===========================
Sample buffer       pbd_ingest     16,384 samples of 24 data bits, two       one per bank
                                   banks of 8,192
LLR buffer 0 and 1  pbd_llr_store  68 rows of 128 lanes of 8-bit LLR,        one read and one write
                                   16 code words per row
Check memory        pbd_ldpc       compressed messages and edge signs for    one read and one write
                                   42 layers and 197 circulants, 128 lanes
=================== ============== ========================================= ===========================

5 Cycle budgets
===============

At 8 Msym/s a symbol is 12 cycles and a sample 6. A 1,000-symbol burst with an
8-symbol guard occupies 12,096 cycles. Stages are pipelined across slots, so
each stage has one slot time for its share, and the decoder may run one slot
behind rate recovery. The budgets that keep back-to-back 1,000-symbol bursts
at 20 iterations free of drops are given below.

=========================== ================================================ ==========================
Stage                       Requirement                                      Cycles per 1,000-symbol
                                                                             slot (P = 128)
=========================== ================================================ ==========================
pbd_ingest writes           one sample per cycle peak, one per 6 sustained   not on the slot path
pbd_mf                      one output per 2 cycles                          about 5,600 for 2,800
                                                                             outputs of both passes
pbd_detect                  search done within 2,000 cycles of the window    2,000
                            read
pbd_estim                   estimation within 1,500 cycles of the            about 5,500
                            postamble's arrival, then one symbol per 4
                            cycles
pbd_track, pbd_demap,       one symbol per 4 cycles (pbd_rrec for Zc of 8    overlapped with the second
pbd_rrec                    or more)                                         pass
pbd_ldpc                    20 iterations of any supported code within       11,000
                            11,000 cycles from handoff to release, at most
                            500 cycles per iteration of full base graph 2
pbd_out                     one report and payload within 300 cycles         300
                            without backpressure
=========================== ================================================ ==========================

The sample buffer holds 98,304 cycles of samples at the top rate, about eight
slots, so a slot has several slot times to finish its second pass. The longest
decode (32 iterations of full base graph 2) is about 16,000 cycles, which sets
the flush bound.

6 Timing and word widths
========================

Timing is closed at 96 MHz on IHP SG13G2 at the slow corner. Every multiply
and every add wider than 16 bits gets its own stage, and the SECDED check of a
RAM output gets its own stage. The 128-lane cyclic shifters and the
check-node datapath are the expected long paths.

The starting word widths are given below. They are to be confirmed against
the implementation-loss target.

======================= =========
Quantity                Width
======================= =========
Input sample            12 bits
Filtered sample         14 bits
Channel LLR             6 bits
APP value               8 bits
Check message           6 bits
Normalization factor    0.75
======================= =========
