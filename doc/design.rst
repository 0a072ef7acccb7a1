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
meet them, as the RTL is built. Where a unit departs from the architecture it
was planned against, its section says so.

The whole instance runs on ``clk_i``. The asynchronous reset is released
through ``pbd_rst_sync``, which is ANDed with ``rst_ni`` so that reset reaches
the design while the clock is stopped. Descriptor fetch is held off until the
RAM clears of pbd_ingest, pbd_llr_store and pbd_ldpc have all finished.

2 Slot flow
===========

A slot context (``pbd_ctx_t``) carries a sequence number, the epoch, the
descriptor, the derived code parameters, the reason so far, the ECC flags, the
results each stage adds and the LLR buffer reference. Each stage-to-stage link
carries, per slot, the context ahead of the first data beat and exactly one
last beat. A context flagged with a reason carries no data beats. Results that
a stage knows only at the end of a slot, such as the Es/N0 estimate, ride on
the last beat (``pbd_end_t``). No stage reorders, drops or duplicates contexts.

Sample reads are requests (``pbd_rd_req_t``) of a tag, a start counter and a
length in filtered outputs. The tag holds the epoch, the low four bits of the
sequence number, the pass and the request number. Each requester has at most
one open request. pbd_ingest reads raw samples from 16 before the start to 16
after the end, and serves them in chunks. The first chunk of a request is 96
raw samples (64 outputs and the filter warm-up) and every later one 64. A
chunk is served only once the write counter has passed its last raw sample,
and the round robin between the two requesters skips a requester whose next
chunk is not ready. pbd_mf emits exactly the requested number of outputs, each
tagged with the counter it is centred on.

A requester cancels by pulsing its cancel line, and a flush start cancels
every open request. pbd_ingest then ends the request with one beat marked
cancel, which passes through the filter. Every requester discards each beat
whose tag is not that of its open request. A sample that follows a counter gap
carries a gap flag, and the filter ORs the flags of its window, so a requester
that meets a gap ends the slot with reason GAP and cancels the rest of the
read.

pbd_plan, pbd_detect and pbd_estim each drive a protect pointer, the window
start of the accepted slot they hold. pbd_ingest takes the pointer of
pbd_estim if it is valid, then that of pbd_detect, then that of pbd_plan, and
drops that slot when the next write would reach it. The drop is a pulse with
the sequence number and reason OVERFLOW. Each holder marks the slot, cancels
its reads and passes the context on, and every later stage ends the slot at
its last beat.

3 Units
=======

3.1 pbd_ctrl
------------

pbd_ctrl holds the AXI4-Lite registers and contains three submodules. Its
register ports stay not ready until the first cycle out of reset.

* ``pbd_ctrl_bank`` holds the two shadow banks and the epoch. It counts the
  contexts in flight per epoch, from ``issue`` (pbd_plan stamps a context with
  its epoch) to ``retire`` (pbd_out finishes its report). On a superframe
  request from pbd_plan it waits until no context of the other epoch is in
  flight, copies either the pending set or the bank in use into the other
  bank, flips the epoch and acknowledges.
* ``pbd_ctrl_wdog`` holds one watchdog per stage, the flush sequencer and the
  scrub tick. A watchdog counts while its stage is busy without progress, and
  trips once, one cycle after the count reaches the limit. A trip on
  pbd_detect to pbd_ldpc, or a write to ``CTRL.flush``, starts a flush. The
  sequencer pulses ``flush.start`` for one cycle and holds ``flush.active``
  for at least four cycles and until ``flush_idle`` is 1.
* ``pbd_ctrl_irq`` holds the interrupt status, the report coalescing with a
  prescaler of 256 cycles, and the four counters kept in pbd_ctrl. ECC events
  arrive as one corrected and one uncorrectable bit per SECDED RAM, eight
  RAMs in all (``ECC_RAMS``). Each sum is registered before it is added to
  its 32-bit counter, so an event reaches the counter two cycles after it
  leaves its unit.

``PAY_SLOT`` is a static register like the ring registers. Its two bits go
to ``pay_slot`` of the static configuration as written, so the reserved
setting 3 reads back as 3, and the units that use the setting take 3 as the
512-byte slot.

pbd_top derives two idle signals for pbd_ctrl. They are listed in the table
below.

================= ============================================ ===============
Signal            1 when                                       Used by
================= ============================================ ===============
``flush_idle``    pbd_plan has no fetch outstanding, every     flush sequencer
                  stage from pbd_detect to pbd_ldpc is either
                  not busy or busy with ``flush_wait_o`` 1,
                  and both LLR buffers belong to pbd_rrec
``instance_idle`` pbd_plan has no fetch outstanding, no stage  ``STATUS.idle``
                  from pbd_detect to pbd_ldpc is busy, both
                  LLR buffers belong to pbd_rrec, the decoder
                  queue is empty, pbd_detect offers no context
                  and pbd_ldpc reports ``idle_o``
================= ============================================ ===============

The busy flag of a stage is the one its watchdog uses. pbd_detect drops it for
a slot that waits at its output with a reject, drop or not-detected reason.
pbd_ldpc is not busy in its pass state, nor while ``pbd_ldpc_pack`` alone
holds a slot, because only pbd_out can hold those slots there.
Items in the decoder queue are treated the same way. During a flush every
queued item is a flushed block job without a buffer or a slot-end item, so
it only waits for pbd_out behind the decoder. ``instance_idle`` counts those
slots as held, as section 3.3 of the Pawcatuck-BDM Interface Specification
requires, and ``flush_idle`` does not, as section 9.3 requires. A flush
therefore ends while pbd_out is held behind a full report ring, with flushed
items still in the decoder queue, in pbd_ldpc and in pbd_rrec.

Once the decoder queue is full, pbd_rrec waits to push its item, takes
nothing more, and the items of later slots wait in the stages before it.
pbd_estim, pbd_track and pbd_demap each drive ``flush_wait_o``, which is 1
during a flush (``flush.start`` or ``flush.active``) while the stage is busy
only with flushed or finished items that wait for the next stage. Such a
stage counts as idle for ``flush_idle`` and stays busy for
``instance_idle``, for ``stat_o.busy`` and so for its watchdog, so
``STATUS.idle`` and the watchdogs are unchanged. Outside a flush every
``flush_wait_o`` is 0, and ``flush_idle`` then equals the idle condition
that ``instance_idle`` uses. The flags are registered. Each takes the flush
of the cycle before together with the next state of its stage, so it is 0
in the first cycle of a flush and can be 1 in the first cycle after one. The sequencer reads ``flush_idle`` only
from the fifth cycle of a flush on, so it sees the exact flag. The states in
which each stage drives the flag are listed in the table below.

=========== ============================== ================================
Stage       States                         What the stage holds
=========== ============================== ================================
pbd_estim   slot sequencer idle, or        a context with a reason, and
            offering a context without a   the symbols of a stream whose
            stream, and stream sequencer   read has ended, up to its end
            idle, draining or ending       marker
pbd_track   ``ST_IDLE`` or ``ST_ABORT``    a context with a reason, in
                                           ``ST_ABORT`` the context of an
                                           abandoned slot, whose end beat
                                           follows once it is taken, and
                                           output symbols up to a last beat
pbd_demap   ``ST_IDLE`` or ``ST_ABORT``    the same, with output LLR beats
=========== ============================== ================================

In these states no read is open, no window is protected, the front units,
the loop and the demapper core are cleared or empty, no symbol is taken
except by a later state, and no step reads ``flush_i``. A stage therefore
finishes alike whether the flush is still active or has ended, and passes
its items on in order once pbd_out moves. During a flush every output beat
that pbd_track or pbd_demap holds belongs to a slot that the next stage has
taken and abandons, or is the end beat of an abandoned slot. The context of
an abandoned slot that pbd_track or pbd_demap offers in ``ST_ABORT`` still
reads reason NONE, because a context on offer must not change. The next
stages take it after the flush like any other context, and its end beat,
marked as a drop with reason FLUSH (or the reason of a drop that came
first), ends it there. pbd_rrec then ends the slot through its
dropped-last-beat path: it releases the buffer that it took, if any, and
pushes one slot-end item with that reason and no block job, so the slot
gets one report, FLUSHED or DROPPED, and no buffer is released twice.

pbd_detect needs no flag, because it is never busy with a context that has
a reason, and a flush marks a context on its output in the cycle after the
start. pbd_rrec and pbd_ldpc need none, because they are not busy while they
wait for the next stage. pbd_rrec is busy during a flush only while it
discards the beats of an abandoned slot, which needs no decoder: they are in
the FIFO of pbd_demap or follow from it once that FIFO has room. The flags of those
stages are tied to 0 in pbd_top. The assertions ``flush_wait_busy``,
``flush_wait_marked`` and ``flush_wait_no_take`` (and ``flush_wait_no_read``
in pbd_estim) check the flag in each stage, ``a_flush_wait_in_flush``,
``a_flush_wait_lag`` (for the registered flags of pbd_estim, pbd_track and
pbd_demap) and ``a_instance_idle_stages`` in pbd_top, and
the properties
``p_flush_wait_*`` of ``make formal-link`` prove for pbd_demap that in these
states the stage owes no beat but the end beat of the context in
``ST_ABORT``. The unit runs ``demap_flush_held``, ``track_flush_held``,
``track_held_bp`` and ``estim_flush_held`` hold the next stage from
the flush start until after the flush end, count the flag as idle, and check
every item after the release. Every other stage stays busy until its last
context and output beat have left.

Each stage gives its watchdog a busy flag and a progress flag
(``stat_o``). The watchdog counts every cycle in which the flag is busy
without progress, and the count restarts when the stage is not busy or makes
progress. A wait for the next stage is kept out of the count in one of two
ways: the stage counts an offered output as progress, or it drops its busy
flag for the wait. A wait for an AXI handshake or response, or for a memory
of the stage, counts neither way. The sources of each stage are given in the
table below.

=========== ==================================== ============================
Stage       Progress                             Busy flag dropped while
=========== ==================================== ============================
pbd_detect  a sample into the correlator, a      a slot with a reason waits
            search step, a write-counter move    at the output
            while the read waits for unwritten
            samples or behind pbd_estim in the
            filter queue, and a context at the
            output
pbd_estim   a preamble or burst sample taken, a  never
            write-counter move while a read
            waits for unwritten samples, and a
            context or symbol on offer
pbd_track   a context or symbol taken, and a     never
            context or symbol on offer
pbd_demap   a context or symbol taken, and a     never
            context or LLR beat on offer
pbd_rrec    a context or LLR beat taken, and a   it waits for a free buffer
            job pushed                           or for decoder queue room
pbd_ldpc    a layer updated, a check row         pass state, and a decoded
            passed, and a row collected          job waits for the packer
pbd_out     a context or payload beat taken,     it waits for ring room
            an AXI handshake, and a report
            finished
=========== ==================================== ============================

pbd_mf hands its filtered samples to pbd_detect and pbd_estim from one queue
in read order. A burst beat that pbd_estim holds at the head of the queue,
because its own symbol output is held, also holds the samples of the read
of pbd_detect, which then sees neither its own beats nor a write-counter
move. pbd_top gives pbd_detect ``fs_held_i`` for this case. pbd_detect
treats it as a wait for samples, so every write-counter move counts as
progress while its read is requested or open. A pile-up behind a held
pbd_out then never trips pbd_detect while the stream flows, and a held
stream still does. A stall of pbd_estim itself trips the watchdog of
pbd_estim, which then flushes both stages. The
assertion ``output_wait_progress`` in pbd_estim, pbd_track and pbd_demap
checks that a held output always counts as progress.

Two read values go beyond the Pawcatuck-BDM Interface Specification.
``STATUS`` bit 5 is set when the last superframe change copied the bank in use
unchanged, and a read of ``COMMIT`` returns the pending flag in bit 16 and the
pending superframe number in bits 15:0.

3.2 pbd_plan
------------

pbd_plan is the AXI4 read manager on the descriptor ring and holds the slot
queue. It contains four submodules.

* ``pbd_plan_fetch`` issues one read burst at a time, of up to eight
  descriptors, while the instance is enabled and the queue has room for all
  of them. A burst stays within one group of eight ring entries, so it never
  crosses a 128-byte block or the ring end.
* ``pbd_plan_queue`` holds the 16 entries in flip-flops. It compares one
  entry per cycle with the write counter and marks an entry begun once the
  counter has reached its window start. A rejected context leaves at once and
  an accepted one once begun. Drop and flush marks are applied to the entries
  in place, and the queue drives the protect pointer of the oldest accepted
  entry. The context on offer sits in an output register that drives
  ``ctx_o`` alone, so a mark reaches the port one cycle after it arrives.
* ``pbd_plan_check`` checks the oldest unchecked entry in the order of
  section 6.5 of the Pawcatuck-BDM Interface Specification. A parity-good
  entry first goes through the superframe handshake with pbd_ctrl, which
  stamps its epoch. It then keeps the end of the last accepted entry for the
  overlap rule.
* ``pbd_plan_code`` derives the code parameters of section 6 of the
  Pawcatuck-BDM Interface Specification sequentially, from a lifting-size
  table and a table of Kb times Zc, with no divider.

The ring settings and the payload slot setting are registered once in
pbd_plan before use. They change only while the instance is disabled.

pbd_plan_code takes the steps below in order, one cycle each unless the
table gives more. Every product and every sum wider than 16 bits is
registered in a step of its own.

=========== =========== ======================================================
Step        Cycles      Result
=========== =========== ======================================================
REGION      1           data region, Qm, B = A + 24, field and payload slot
                        checks
PILOTS      1           data symbols S
BITS        1           G = Qm S
RATE        1           100 A and 67 G
GRAPH       1           base graph
COUNT       C           block count C
DIVIDE      15          bits and symbols per block, with their remainders
SHARE       1           K', known bits, first block of the larger E_r
BLOCK       1           E_r of block 0 (one product), Kb
LIFT        1 to 39     Zc and iLS, one table entry per cycle
SIZES       1           K, Ncb, largest E_r, K' + 2 Zc
FILLER      1           F, rate check of K' + 2 Zc against the smallest
                        E_r
SPAN        1           min(largest E_r + F, Ncb)
COLUMNS     1 to 67     transmitted columns, one Zc per cycle
LAYERS      1           layer count, check of the transmitted columns
                        against the 52 LLR rows
DONE        1           parameters valid
=========== =========== ======================================================

COUNT compares B with a constant table of the most bits that C blocks carry
(Kcb for one block and C (Kcb - 24) beyond), one candidate per cycle from
C = 1. DIVIDE then divides B + 24 C (B alone for one block) and S by C. It is
a restoring division with a four-bit remainder, run on both 15-bit dividends
side by side, one quotient bit per cycle. A remainder r of the block length
gives K' one above the quotient and C - r known bits, and a remainder of the
symbol division gives the number of blocks that take one symbol more. Kb is
taken from K', which gives the same value as B does, because K' = B for one
block and K' is above 640 for more. The segmentation adds C + 17 cycles to a
descriptor. ``make run-plan_unit`` measures 45 to 118 cycles from start to
done over one to nine blocks.

LAYERS refuses a code with more than 52 transmitted columns, because its bits
would need LLR rows past 51. No descriptor that passes the other checks is
refused by it. Base graph 2 has 52 columns. Base graph 1 is chosen only when
100 A > 67 G, so G < 1.5 A. With one block, E = G, K' = A + 24 and
F = 22 Zc - K', so E + F < 0.5 A + 22 Zc < 33 Zc, because A < K' <= 22 Zc.
With C blocks, the largest E_r is at most G / C + 4 and K' is at least
(A + 24) / C + 24, so E + F < 0.5 A / C + 22 Zc < 33 Zc again, because
A / C < K'. A base-graph-1 code therefore has at most 2 + 33 = 35 columns.
The check is kept as a guard, and the assertion ``a_rows_fit`` holds every
accepted code within the 52 rows.
``make run-plan_unit`` reaches it by forcing the graph choice to base graph 1
on entries that the rate rule gives to base graph 2, and expects the reject
from the reference model under the same force, on both sides of 52 columns.

FILLER refuses an entry whose block 0 falls short of K' + 2 Zc bits, the
rate check of section 6.5 of the Pawcatuck-BDM Interface Specification. The
sum is registered in SIZES and compared in FILLER, so the check adds no cycle.
The cap was chosen with ``make rate-sweep``, which decodes the single-block
codes of base graph 2 up to A = 292 (K' of 25 to 316) and of base graph 1
(317 to 2,816) with the bit-true decoder model of the pbd_ldpc unit test.
The LLRs are noiseless at +31 and every block runs 20 iterations. The
decoder treats every code word alike, so the all-zero block stands for every
payload, with early stop off and a bit left at zero counted as wrong. The
results of ``rate_sweep.py --width 1`` are listed below. This run takes
every K' and decodes E_0 from K' + 2 Zc to K' + 3 Zc.

=================================================== ==========================
Quantity                                            Result
=================================================== ==========================
Values of K'                                        2,792
Codes at or above the cap                           195,438
Failures among them                                 0
Highest accepted K' / E_0                           11/12 (K' = 22 Zc)
Decodable shortfall below the cap, smallest         1.30 Zc (base graph 1,
                                                    Zc = 40)
Decodable shortfall below the cap, largest          1.58 Zc (base graph 2,
                                                    Zc = 24)
=================================================== ==========================

The smallest decodable E_0 depends on the lifting size, so the cap is set at
the core parity, which keeps the check to one add and one compare. At every
lifting size, codes 1.3 Zc short of the cap still decode and are refused
(section 4 of the Pawcatuck-BDM Known Issues). By default
``make rate-sweep`` decodes E_0 up to K' + 4 Zc, where two extension
columns are sent in full, and this longer run has not been made with the
final script. It decodes single blocks only. A
block of a burst with C > 1 has the code of a single block of the same K',
with known bits that start at +127 like fillers and an E_r of at least E_0,
so it is not swept on its own.

3.3 pbd_ingest
--------------

pbd_ingest holds ``s_axis_tready_o`` high once its RAM clear is done and
writes every sample, whether or not the instance is enabled. A sample is
registered for one cycle and then written with its gap flag. The write counter
moves once the write has reached the array. The sample buffer is two
single-port SECDED RAMs for even and odd counters. A read of the bank being
written in that cycle waits, so writes never stall.

Each requester has a small state machine (idle, setup, arm, active) with its
tag, next raw counter, remaining length and a saturated count of samples
available. A chunk is granted to one requester and issued one raw sample per
cycle. Reads return after the three-cycle RAM latency into a five-entry
output FIFO, and a read is issued only with credit for every read in flight.
The third cycle registers the macro output before the SECDED check (section
4). Cancel markers take priority over reads.

Every output of pbd_ingest is driven by a register (section 7.2). The FIFO
hands its head to an output register that drives ``raw_o`` and is refilled in
the cycle it is taken, so one beat per cycle still passes and a beat leaves
one cycle later than it would from the FIFO. The request ready of each
requester is loaded from the next state and marker, so it keeps the value of
the idle test with no cycle lost. The clear-done flag, which drives both
``init_done_o`` and ``s_axis_tready_o``, and the ECC events of the two banks
are registered once, one cycle after the RAM wrappers give them.

The overflow check takes the distance from the next expected counter to the
protected start. It fires at two samples short of a full buffer, so the drop
is out no later than the write that reaches the protected start. The drop can
therefore come up to two samples earlier than section 9.2 of the
Pawcatuck-BDM Interface Specification states. One slot is dropped once, even
while its holder takes several cycles to move on.

The oldest of the three protect pointers is registered before the 48-bit
subtract, because the pointers arrive late in the cycle from other units. The
extra cycle does not delay a drop. A slot's start does not change while it is
held, and a slot that becomes held has passed the late check, so it lies
about 2,000 samples inside the limit. The drop is still taken only for a slot
that is held in the cycle of the decision, so the stale pointer cannot drop a
slot that has just been released.

The words of counters skipped by a forward jump still hold samples of an
older lap, and no word records the counter it was written for. pbd_ingest
therefore keeps the last four forward jumps as ranges of skipped counters in a
small table, oldest first. Each range is retired once the write counter is a
buffer past its end, and a fifth jump pushes the oldest into the skip floor.
For every open request, the next raw counter and the last raw counter of the
request are compared with both ends of every range and with the floor. The
subtracts take one stage and their signs are combined in the next, and a hit
marks every later beat of the request with the gap flag. A jump is first
registered and its direction is taken in a stage of its own, so a range
reaches the table three cycles after its sample and marks a request two
cycles later. The skipped counters become readable three cycles after the
sample, so reads pause for four cycles after every gap. An assertion checks
that a range is never retired before the write counter is a buffer past its
end.

3.4 pbd_mf
----------

pbd_mf keeps one 33-tap delay line per requester, with the gap and ECC flags
of each tap. A beat shifts only the line of its requester, so interleaved
chunks never mix. A request emits nothing until 33 of its own beats are in
the line, so its first 32 raw samples are warm-up and the lines need no reset.

One set of 17 multipliers and one adder tree serve I and Q in turn. A beat
that produces an output, or a cancel beat, holds the arithmetic for two
cycles, and ``raw_ready_o`` is low in the second. Warm-up beats only shift
their line and are taken every cycle. The line is read in the two cycles
after its beat was taken, and the next beat that shifts it is taken in the
second of them at the earliest. The arithmetic has seven stages:

1. symmetric pre-add of 16 tap pairs, plus the centre tap, of I in the first
   cycle and of Q in the second
2. 17 products, with the coefficient set (``SH_MF_SEL`` of the bank of the
   tag's epoch) taken straight from the static registers
3. five stages of adder tree, with the rounding constant added at the
   unpaired leaf of the first level.

The sum is shifted by 15 and saturated to the filtered-sample width on its
way into the output queue. The tree cannot overflow, so adding the rounding constant at a leaf gives the
same result as rounding half up after the tree. ``make run-mf_random``
compares every output bit for bit with a reference convolution.

Each beat that produces an output reserves an entry of an eight-entry output
queue when it is taken, with its tag, counter and flags. I and then Q are
written into the entry as they leave the tree, and the entry is offered once
Q is in. A beat is taken only while an entry is free, so the pipeline never
stalls. One shared output bus carries a valid per requester. Cancel beats
pass through without a sample.

The first output of a request may leave at most 64 cycles after its first raw
beat. This covers the 32 warm-up beats at one per cycle, the rate at which
pbd_ingest serves a chunk, and up to 32 cycles of pipeline. The limit is
about the time that the 35 outputs of the unique-word read of pbd_estim take
at the output rate, so the four reads of a slot add at most 256 cycles to
the filter's share of a slot.

``make synth TOP=pbd_mf`` gives the figures below. Multipliers are counted
from the Booth mapping messages of the Yosys log.

=================== =============
Quantity            Value
=================== =============
Cells               31,087
Flip-flops          3,872
Multipliers         17
Area                500,790 um2
Worst setup slack   +0.89 ns
=================== =============

The two worst paths start at unit ports, which carry an input delay of 30%
of the period. One runs from the raw beat through the 48-bit counter
subtract into the output queue (+0.89 ns), and the other from the static
coefficient registers through the set multiplexer into a product register
(+0.92 ns).

3.5 pbd_detect
--------------

pbd_detect handles one slot at a time with a state machine (idle, request,
receive, cancel, drain, search, output). It reads the search window of section
5.1 of the Pawcatuck-BDM Interface Specification as one request and correlates
the samples as they arrive.

The filter output enters through a two-entry register slice
(``pbd_skid``), so the ready towards pbd_mf is a register, and every other
output of the unit is a register too. The handshake flags and the protect
pointer are loaded from the next state, so they change in the same cycle as
the state. The read cancel and the watchdog progress leave one cycle after
the event. A cancel therefore reaches pbd_ingest at the earliest one cycle
after the handshake of its request, while the read is open there, and the
unit waits in its cancel state for the cancel beat or the last beat of that
read before it can request again.

The samples of the read pass through a 32-entry queue ahead of the
correlator, which takes one sample every three cycles where pbd_mf delivers
one every two. pbd_mf has one output for both requesters, so without the
queue each chunk of the window read would hold the samples of pbd_estim
behind it for half as long again as the filter needs. A chunk of 64 outputs
followed by a chunk of pbd_estim leaves at most 22 entries in the queue. The
search starts once the queue is empty and the correlator has taken its last
sample.

``pbd_detect_corr`` accepts one sample every three cycles and keeps the 33
hypotheses in eleven units of three lanes. Each unit is a ``pbd_detect_lane``,
which gets the number of the lane at its ring head as an input, so that one
layout serves all eleven. The lane number and the sample stage reach the
unit one cycle ahead (the next state of ``pbd_detect_corr``), and the unit
registers the position of the sample in the preamble, its reference symbol
and the segment flags, so the symbol lookup never lies in front of the
segment adders. The lanes of a unit sit in a
three-entry ring that moves one place every cycle, so every lane passes its
unit's adders once in the three cycles after a sample, and the lane state
needs plain flip-flops without enables. A visit adds the sample to the lane's
segment sum using sign sums (I + Q and I - Q), adds the power of the sample of
the previous visit to the lane's window energy, and adds the differential term
of a segment that closed on the previous visit to the lane's sum D. One
squarer forms I squared and Q squared in the two cycles after a sample.

A sample closes segments on at most three lanes, and these sit at different
ring phases, so at most one segment closes per cycle. A closed segment goes to one
shared complex multiplier (four multipliers), which forms the product with the
lane's previous segment. The term is ready three cycles later, when the lane
is back at the head of its ring. The three cycles are the multiplier latency
of two cycles (``MUL_LATENCY`` in ``pbd_pkg``, operands and product
registered) and one for the sum, and elaboration fails unless they equal the
ring length. The first sample of a segment, the first power of a window and
the first product of a lane replace the sum they would add to, so the rings
are never cleared.

``pbd_detect_peak`` starts six cycles after the last sample (one ring turn and
the term latency), once its energy and differential terms have landed, and
reads the lanes in order, each while it sits at the head of its ring. For each
lane it shifts D and 16 times the energy into range, four bits or one bit per
cycle, takes the magnitude and angle of D from the iterative CORDIC
``pbd_cordic_iter`` in vectoring mode, and divides the magnitude by the
shifted energy with a 16-step restoring division. The CORDIC gives the same bits as ``pbd_cordic_vec``, and the
division of one lane overlaps the CORDIC of the next. With reference symbols
of plus or minus 1 per component, D is twice C of section 7.2 of the
Pawcatuck-BDM Interface Specification, so the quotient is the metric L as an
unsigned Q0.16 value. A zero energy gives a zero metric.

The peak and the second peak at least four lanes away are tracked as the
quotients arrive. The second peak is the larger of the running maximum as it
stood four lanes before the peak and the maximum of the lanes from four past
the peak on. The decision and the collision test follow section 7.2 of the
Pawcatuck-BDM Interface Specification, with the collision level formed by one
multiplication. The timing is the peak lane less 16, in half symbols, and the
coarse frequency is the angle at the peak divided by eight.

The search ends at most 1,055 cycles after the last window sample, under
about half of its budget, because the queue can still hold some 30 samples
when the last one arrives. Every hypothesis already passes through one serial CORDIC and one
serial divider, so a slower search would not save hardware.

The stage reports watchdog progress for every sample it takes and every
hypothesis the search finishes. While its open read waits for samples that
are not yet written, every move of the write counter of pbd_ingest counts
too, as section 9.4 of the Pawcatuck-BDM Interface Specification requires. A
slot that waits at the output for pbd_estim counts as progress, and it still
counts as held for ``STATUS.idle``. A write-counter move also counts while
pbd_estim holds the head of the filter queue (``fs_held_i``, section 3.1),
and it counts from the read request on, because the request itself can wait
behind the queue.

The metric is computed by division, where section 7.2 of the Pawcatuck-BDM
Interface Specification calls for comparisons by multiplication, and the
magnitude of C comes from the CORDIC rather than an exact modulus.

3.6 pbd_estim
-------------

pbd_estim holds up to two slots. One sequencer estimates a slot while a
second one runs the burst read of the slot before it, and a slot makes three
reads, each with its own tag:

1. the preamble, 2P + 1 outputs from half a symbol before the detected timing
2. the unique word, 35 outputs from one sample before the unique word at
   the preamble timing rounded to a sample
3. the whole burst in the second pass, 2N + 3 outputs.

``pbd_estim_seg`` derotates the preamble samples by the coarse frequency and
forms the 8-symbol segment sums at three half-symbol offsets (-1, 0 and +1),
and it hands every derotated sample to the store of ``pbd_estim_pass``. The
unique word is read as a 16-symbol preamble of its own, derotated by the
preamble estimate, with two more samples at its end for the window of its
last on-time point. Its first two symbols are left
out of its sums, because the data symbols ahead of them leak into the outer
offsets and move the unique-word timing by about 0.025 sample (RMS) at any
Es/N0.

``pbd_estim_solve`` sequences the estimate. Every product of the estimate
comes from one shared 27 by 24-bit multiplier. A step presents its operands,
which are registered, and reads the product ``MUL_LATENCY`` cycles
later (2, set in ``pbd_pkg``), so the multiply has a stage of its own. Every
schedule names its steps, and each read step is defined as its request step
plus that latency, so a deeper multiplier moves every schedule with it. The
submodules below present their operands to ``pbd_estim_solve`` and take the
product back, and the lag and interpolation products carry their indices
along a pipeline of the same depth.

The segment rotations run on the pipelined CORDIC of ``pbd_estim_seg``, one
item per cycle. That CORDIC derotates the samples of a read and is idle once
the segments are full, which is when the solver starts. Every vectoring runs
on one iterative CORDIC (``pbd_cordic_iter``), one item at a time.
``pbd_estim_seg`` keeps a multiplier of its own for the energy, because it
works at the sample rate. The sharing leaves the arithmetic unchanged, so
every result is bit for bit that of a datapath with one unit per step.

``pbd_estim_seg`` tracks every entry of its CORDIC along the 16-cycle
pipeline, both whether it is a rotation of the solver and whether it entered
after the last clear. A rotation result goes back to the solver and never
into the segment sums. A sample of an aborted read that leaves the pipeline
after the clear is dropped, so that it cannot enter the sums of the next
slot's read.

``pbd_estim_solve`` contains four submodules.

* ``pbd_estim_lag`` forms the segment lag products, four products per term,
  for lags of 1, P/32 and P/16 segments. On the on-time segments each lag
  unwraps the next, and the P/16 lag gives the frequency that turns the
  segments for the timing. On the interpolated segments each lag is
  unwrapped about that frequency, and the three angles are summed with
  fixed weights per preamble length (below).
* ``pbd_estim_rot`` turns the segments back by that frequency with a CORDIC
  rotation and sums them into the three correlations, the interpolated
  segments into one sum for the phase, or the block sums of the on-time
  pass into the correlation of the postamble gate.
* ``pbd_estim_timing`` takes the ratio q = (c - a) / 2b of the correlation
  magnitudes a, b and c at offsets -1, 0 and +1 and maps it to the timing
  offset by a 65-entry table over q from -2 to 2 with linear interpolation.
  For the preamble it then forms the segments interpolated at that timing,
  six products per segment, from which frequency and phase are estimated
  again.
* ``pbd_estim_pass`` refines the timing of the ratio by an on-time step
  over the stored samples of the read (below), and it gives the block sums
  and energy of the postamble gate and the phase of the unique word. It
  holds ``pbd_estim_points``, which interpolates the known symbols and sums
  their correlations, ``pbd_estim_step``, which turns the sums into the
  step, and ``pbd_estim_blocks``, which sums the correlation of the on-time
  points in blocks of 8 symbols. The first two are laid out as separate
  parts (section 7.4).

The weights of the three lag angles are those of the least-variance
unbiased combination for white noise on the segment phases. At high Es/N0
the angle of a lag of L segments follows the sum of the last L segment
phases less the sum of the first L, divided by P/8 - L, and the weights
minimize the variance of the sum under the condition that the weights times
the lags add up to one segment step. They are held in 2^-21 and scaled so
that the weighted sum comes out in 2^-24 cycle per symbol, each set summing
exactly to 2^21. Each product has its own step on the shared multiplier, and
the sum adds one product per step. The weights are listed below.

====== ================ ================ ================ ====================
P      Lag 1            Lag P/32         Lag P/16         Standard deviation
====== ================ ================ ================ ====================
32     629,146 (0.300)  629,146 (0.300)  419,430 (0.200)  1.03
64     358,052 (0.171)  460,350 (0.220)  204,600 (0.098)  1.02
96     250,745 (0.120)  341,927 (0.163)  136,771 (0.065)  1.02
128    192,988 (0.092)  270,185 (0.129)  102,928 (0.049)  1.02
====== ================ ================ ================ ====================

The last column is the standard deviation of the estimate from the segment
phases over that of the Cramér-Rao bound of the preamble, at high Es/N0. The
P/16 lag alone, which the second pass used before, gives 1.15 at every
preamble length. At P = 32 the two first lags are both one segment and share
its weight of 0.6.

The ratio replaces the vertex of a parabola through the three magnitudes,
which grows without bound as the peak reaches an outer offset and timed a
unique word 0.9 sample off its read centre about 0.1 sample late. The tables
sit in ``pbd_estim_shape``, which ``rtl/estim/gen/gen_estim_shape.py``
generates from the transmit RRC filtered by the stored taps of each
coefficient set. Every set has a preamble table, for an ideal sequence, and
a unique-word table, for the unique word itself without its first two
symbols, so that its sidelobes do not bias the timing. The slot's
``SH_MF_SEL`` selects the pair, so the tables hold only for the coefficient
sets of the Pawcatuck-BDM Interface Specification, section 3.3.

The ratio timing carries self-noise from the data symbols next to the
known ones, because its outer correlations lie half a symbol off the symbol
times, where the pulse of a neighbouring data symbol is far from zero. It
therefore only starts the on-time step of ``pbd_estim_pass``, which sees the
data symbols only in proportion to its own timing error.

The step interpolates the known symbols at the ratio timing with the cubic
Farrow interpolator of ``pbd_estim_interp``, one point a cycle, from a store
of 257 derotated samples. The weights are evaluated once per pass, because
the fraction mu holds for the pass. The points are the on-time symbols 1 to
P - 2 of the preamble or 1 to 15 of the unique word, whose windows lie
inside the read. For coefficient sets 2 and 3 the points half a symbol off
time count as well where they lie at least three symbols from the data,
because at these roll-offs the on-time samples alone carry only 65% and 47%
of the timing information that the Cramér-Rao bound counts. At roll-offs
0.05 and 0.1 the data leak into those points more than they add. The pass
forms the correlations C with the known symbols and D with the derivative
of the known signal, which sums the known symbols within 4 symbols weighted
by the pulse slope in 2^-10, and the energy E of the on-time points. Because
the derivative of a known sequence is odd about each symbol, the known
symbols alone give D no part in phase with C, and the timing moves by
``K Re(D C*) / |C|^2`` samples. The data enter D only through the timing error
left by the ratio. The Farrow interpolator delays the signal by slightly
more or less than mu, so the step lands off the true timing by a bias that
is taken off from a 33-entry table over mu. The tables (slopes, gains K and
biases per set and sequence) sit in ``pbd_estim_slope``, which
``rtl/estim/gen/gen_estim_slope.py`` generates from the transmit RRC
filtered by the stored taps, and the model of the unit test imports the
floating-point form of the same step from that script. The preamble pass
starts when the ratio timing is known and runs beside the refined frequency
and phase. The phase of C moves with the timing it is
taken at, and for the 16 symbols of the unique word by about 0.4 rad per
sample, which would carry the timing error of the ratio into the frequency
refinement. The phase of the unique-word C is therefore turned by the step
times a slope that ``pbd_estim_slope`` also holds per set over mu. The
known symbols of the first point are loaded at the start of a pass, so its
first point meets the Farrow weights six cycles after the start.

Every multiply and every add wider than 16 bits of the pass has a stage of
its own. A point takes three interpolation stages (products, pair sums,
point) and three correlation stages. The first correlation stage applies the
signs of the known symbol for C and forms the products of D and E, the second
forms their pair sums, and the third adds them to C, D and E. Once the last
point has left the sums, ``pbd_estim_step`` registers the magnitudes of C and
D, the sum E, the table entries at mu and the on-time count, and then runs
the step in the 32 cycles listed below. C and D are brought to 16 bits
before the products, and each restoring division step makes one
subtraction.

===== ==========================================================
Cycle Operation
===== ==========================================================
0     shifts sc and sd, C and D reduced to 16 bits, C for the
      unique-word phase, E for the postamble gate, bias and turn
      differences of the table
1     products of the reduced C and D
2     numerator and denominator
3     magnitude of the numerator
4     division start and overflow check
5-22  18 restoring division steps
23    sign of the ratio
24    products with K and with the bias and turn differences
25    shift by 2^(sd - sc), bias and turn at mu
26    timing moved by the step
27    bias taken off
28    timing held to its limit
29    timing change from the ratio
30    product of the change and the turn
31    timing and turn taken
===== ==========================================================

``make synth TOP=pbd_estim_pass`` met setup at the slow corner with
+2.232 ns, on the product of E and the on-time count, before the block sums
of the postamble gate were added. It has not been run since. In ``make
synth TOP=pbd_estim`` the worst path of the pass is that product, at
+2.664 ns.

The preamble ratio is held to 1 and its timing to one sample, because
detection leaves the preamble within half a sample of its lane. The unique
word goes through the same timing steps, with its ratio held to 2 and its
timing to 1.25 samples, because a symbol-rate offset of 50 ppm moves it by
up to 0.4 sample on the longest burst, on top of the half sample of its
rounded read position. The two timings refer to the preamble and
unique-word centres, which lie D = N - 8 - P/2 symbols apart. Their
difference t (in samples) gives the drift d = t / 2D, by a restoring division
by D, rounded to 2^-22 and held to plus or minus 511 (122 ppm), the range of
the report field. The limit also keeps the interpolator within one sample of
its start over a 4,096-symbol burst. The timing at symbol 0 is the preamble
timing less d (P - 1) samples, and the phase refers to that instant.

``pbd_estim_uw`` decides whether the unique word may refine the frequency,
by the refinement rule of the Pawcatuck-BDM Interface Specification, section
4.5. The preamble Es/N0 is r / (1 - r), where ``r = |C|^2 / (2 L E)`` is the
signal fraction of the L on-time points of the preamble pass. C and E come
from the same interpolated points, so the gain of the interpolator cancels
and the estimate follows the Es/N0 of the burst at every roll-off and timing
offset, up to the floor of the interpolation error.

The stored samples are turned by the detection frequency only, which at
carrier offsets near 2% can lie about 40 steps of 2^-16 from the refined
frequency. Over the P - 2 points of a preamble of 96 symbols such a residual
turns the points through 0.06 cycle and lowers ``|C|^2`` by about 1%, which at
27 to 31 dB would bring the estimate down to 18 to 20 dB. The gate therefore
takes C from blocks. ``pbd_estim_blocks`` sums the correlation of the on-time
points in blocks of 8 symbols (block b holds symbols 8b to 8b + 7, and block
0 starts at symbol 1) and finds one shift that brings every block below
2^14. Once the pass is done, ``pbd_estim_rot`` turns block b back by the
refined frequency less the detection frequency times 8b + 3.5 symbols, on
the CORDIC of ``pbd_estim_seg``, and sums the blocks into C. Within a block
the same residual turns the points through 0.005 cycle, which lowers ``|C|^2`` by
less than 0.01%. E needs no rotation. The rotation issues P/8 items, one a
cycle, into the 16-stage CORDIC.

The rule holds the estimate at 100 (20 dB). The division gives the ratio
R = floor(2^16 r), or 2^16 when r is 1 or more, and the test is
R P^3 >= 48 D^2 (2^16 - R) together with D^2 <= floor(100 P^3 / 48). Both
are exact in integers, so neither a division nor a rounded threshold enters
the decision. The two sides take two products on the shared multiplier.
The threshold leaves five standard deviations of the phase across D within
half a cycle for a preamble estimate up to 1.8 times the Cramér-Rao bound.
In ``make run-estim_gate`` the preamble estimate of the 19 bursts with
P = 96 at 26.8 to 31.7 dB and carrier offsets of 1.4 to 2% lies between
24.6 and 30.5 dB, below the Es/N0 sent by the interpolation floor of each
roll-off.

The phase error at the unique word, sampled at its own timing, then gives a
frequency correction by a second restoring division by D, run in step with
the drift division. Otherwise the residual is left to pbd_track. The
frequency passed on is per symbol index, that is f (1 + d), because the
symbols arrive (1 + d) symbol periods apart. At P = 32 and 15 dB the RMS
frequency error of this unit is 28.78 in 2^-16 over 57 bursts that the
postamble does not refine, against 27.03 for the floating-point receiver on
the same bursts (``make run-estim_unit``), and the Cramér-Rao bound is 25.1.

``pbd_estim_interp`` is a cubic Farrow interpolator followed by a
CORDIC rotation by the running phase, and it takes one symbol every 4 cycles.
The position of each symbol is kept in samples with 21 fraction bits. It
starts at the timing of symbol 0 and advances by 2 (1 + d) samples per symbol,
so a wrap of the fraction moves the next symbol's window by one sample. A
symbol that is due holds the four-sample window until the next 4-cycle frame
starts, and a four-entry input queue lets the samples run ahead meanwhile.
Each of the two Farrow branches (``pbd_estim_farrow``, I and Q) evaluates a
cubic in u = mu - 1/2, where mu is the position fraction. The window is
reduced to the sums and differences of its inner pair (x0, x1) and outer
pair (xm, x2), and four sub-filters weight them by constants in 1/32, the sums
for the even powers of u and the differences for the odd ones. The constants
are listed below. The eight constant products and the four sub-filter sums
take one stage each in the symbol's first frame. The three Horner products
then share one multiplier in phases 2, 0 and 3 of the next two frames, each
followed by its sum in the next cycle, so three symbols use the multiplier
and the adder at different phases. Each Horner product is shifted right by
14 with a floor, the sums are 23 bits wide and cannot overflow, and the last
sum holds 32 times the interpolated sample, as the bit-true model of
``make run-estim_interp`` computes it. ``pbd_estim_interp_rot`` applies the
CORDIC gain with one multiplier, x and y in turn, and runs the 14
micro-rotations in four stages of one frame each. The output is four times
the filtered sample,
saturated, one value per burst symbol from the preamble through the
postamble. A symbol is issued only while the 12-entry output queue has room
for it, for every symbol in flight and for an end marker, and symbol indices
are counted where the queue is read.

The sub-filter constants, in units of 1/32, are given below.

===== ============= =============
Power Inner pair    Outer pair
===== ============= =============
0     18 (x0 + x1)  -3 (xm + x2)
1     35 (x1 - x0)  -2 (x2 - xm)
2     -11 (x0 + x1) 12 (xm + x2)
3     -21 (x1 - x0) 8 (x2 - xm)
===== ============= =============

The interpolator does not pass through the samples. Its gain for the signal
is 0.949 to 0.957 and varies by at most 0.8% with mu, and pbd_track takes the
amplitude from the known symbols anyway.

``make synth TOP=pbd_estim_interp`` gives the figures below for this
interpolator and for the cubic Lagrange interpolator it replaced. Yosys maps
most of the constant products to small Booth multipliers, which a shift-and-add
form could save.

================= ============ ============
Quantity          Optimized    Lagrange
================= ============ ============
Cells             17,919       15,281
Area              272,793 um2  231,804 um2
Booth multipliers 11           3
Worst setup slack +2.48 ns     +2.46 ns
================= ============ ============

The output slice added since brings the interpolator to 18,612 cells and
285,329 um2, with +2.08 ns under the port bounds of section 3.6.

The interpolator and the matched filter set a floor under the reported
Es/N0. At two samples per symbol the interpolation error grows towards the
band edge, so it is smallest for symbols on the sample grid and peaks half a
sample off it, and a 33-tap filter adds intersymbol interference of its own
at the low roll-offs. pbd_track counts the error as noise of fixed power
relative to the signal, so the report follows
``10 log10(1 / (1/rho + 1/rho_f))``, where rho_f depends on the roll-off and
on the timing offset of the burst. At roll-offs 0.05 and 0.1 it also falls
with the carrier offset, because the matched filter comes before the
derotation. The floating-point receiver uses the same interpolator. The
floor splits into the parts below, each the worst ratio of signal to error
over timing offsets of 0 to 1 sample in steps of 1/8, for random data
(``make float-floor_parts``). Truncation is the transmit RRC through the 33
stored taps sampled exactly at the symbol times.
Interpolation is the interpolator on a matched filter of 193 taps. The
bit-true column compares a noise-free burst of 12-bit samples through the
integer filter and the bit-true interpolator with the same burst in floating
point.

=== ======== ========== ============= ======== ========
Set Roll-off Truncation Interpolation Both     Bit-true
=== ======== ========== ============= ======== ========
0   0.05     40.8 dB    37.0 dB       35.4 dB  64.4 dB
1   0.1      53.1 dB    36.9 dB       36.7 dB  64.5 dB
2   0.2      48.9 dB    36.5 dB       36.4 dB  64.4 dB
3   0.35     65.7 dB    36.6 dB       36.6 dB  64.4 dB
=== ======== ========== ============= ======== ========

The word widths lie some 28 dB below the rest, and the 12-bit input sets
most of that column. The reports of single bursts scatter below the pulse
figures, because the estimate uses few known symbols, while the timing
estimate of the float receiver adds little (within 0.023 sample on these
bursts). The lowest Es/N0 that the float receiver reports for bursts sent at
60 dB, with timing offsets across one sample and the same noise level
between the bursts, is listed below (``make float-esn0_floor``, 18 bursts per
set).

=== ======== ================
Set Roll-off Lowest report
=== ======== ================
0   0.05     31.30 dB
1   0.1      31.37 dB
2   0.2      34.44 dB
3   0.35     34.14 dB
=== ======== ================

The design was chosen from the parts that the cubic Lagrange interpolator
and the 33-tap RRC of every roll-off gave, listed below with the same
command and definitions. Its lowest reports were 23.42, 26.87, 27.50 and
26.89 dB.

=== ======== ========== ============= ======== ========
Set Roll-off Truncation Interpolation Both     Bit-true
=== ======== ========== ============= ======== ========
0   0.05     29.6 dB    29.7 dB       25.7 dB  62.9 dB
1   0.1      41.7 dB    29.5 dB       28.9 dB  62.7 dB
2   0.2      48.9 dB    28.9 dB       28.9 dB  62.9 dB
3   0.35     65.7 dB    28.0 dB       28.0 dB  62.9 dB
=== ======== ========== ============= ======== ========

Two changes bring every part to 35 dB or more. Sets 0 and 1 hold the
33-tap filter of least intersymbol interference after the transmit RRC, with
the filter energy weighted by 0.01 against it (``dv/scripts/rrc_coefs.py``).
This costs 0.012 dB (set 0) and 0.004 dB (set 1) of matched-filter gain and
leaves the register map as it is. The cubic Lagrange interpolator gave way
to the cubic Farrow interpolator above, whose eight constants minimize the
squared error over the signal band of the four roll-offs and were then
rounded to 1/32 for the largest worst-case ratio. It keeps the four-sample
window, the 2N + 3 outputs of the burst read and one multiplier per branch.
Longer interpolators were weighed against it, as listed below
(``make float-floor_parts FLOOR_ARGS=--candidates``, worst over mu of the
interpolator alone and then with the stored taps). Six points would need two
more samples per burst read and three times the products for a gain that
the truncation of sets 0 and 2 takes back.

====== ===== ============= ============= ============= =============
Points Order Set 0         Set 1         Set 2         Set 3
====== ===== ============= ============= ============= =============
4      3     29.7, 29.2 dB 29.5, 29.4 dB 28.9, 28.9 dB 28.0, 28.0 dB
4      3     37.0, 35.4 dB 36.9, 36.7 dB 36.5, 36.4 dB 36.6, 36.6 dB
6      3     52.0, 40.5 dB 52.1, 49.4 dB 52.8, 47.9 dB 53.7, 53.5 dB
8      3     61.6, 40.8 dB 62.1, 52.5 dB 62.0, 48.4 dB 59.2, 58.2 dB
====== ===== ============= ============= ============= =============

The first row is the cubic Lagrange interpolator and the second the
interpolator in use. The timing tables of ``pbd_estim_shape`` are generated
from the stored taps, so sets 0 and 1 have new tables. Section 4.5 of the
Pawcatuck-BDM Interface Specification gives rho_i of each set at carrier
offsets up to 2%, from ``make run-esn0_edge`` (Target Campaigns, section 4).

In ``make run-top_mcb_high_esn0`` (8PSK and 16APSK, N = 4,096, 28 dB, seeds
1 to 3) the RTL reported 27.18 to 28.33 dB, and ``float_rx.py`` 26.99 to
27.98 dB on the same stimulus, within 0.97 dB of the RTL for every burst.
The cubic Lagrange interpolator had given 25.25 to 26.95 dB on the RTL.

The context leaves for pbd_track once the unique word has been estimated and
the stream of the slot before has ended. The stream sequencer then takes the
burst read with its own copy of the slot's sequence number, epoch, length,
read start and estimates. For a burst of at most 256 symbols the estimating
sequencer takes the next context at once. The two sequencers share the one
read port of pbd_estim, which has one open request at a time. The burst read
waits while the estimating sequencer has a read open or is about to take a
context, so the preamble read of the next slot goes first and its estimate
runs while the burst is read. A longer burst read outlasts that estimate and
would hold the unique-word read of the next slot behind it, so the next
context waits until the stream has ended. The estimate then takes at most
1,500 cycles after the preamble read in either case.
A drop or flush ends the slot of each sequencer. A read that has not yet
been offered to pbd_ingest is not made, and an abort in the cycle of the
handover is passed to the stream, which then ends with a marker without
reading.

The overlap keeps short bursts at the top rate. With P = 128 and 192
symbols, a slot in pbd_estim is the preamble read (shared with the window
read of pbd_detect), the burst read of the slot before, the unique-word read
and the refinement. Temporary probes on the run of ``make
run-top_b2b_p128`` put this at about 2,330 cycles per slot before the
on-time passes, which add 55 cycles after the unique-word read (``make
run-estim_unit``), against 2,400 cycles of air time, where the reads of one
slot in turn took about 3,200. The test itself gives a report lag behind
the burst end of at most 971 samples over the first ten bursts and 897 over
the last ten, so the lag does not grow.

pbd_estim drives the protect pointer of the stream while its burst read is
pending or open, because that slot is the older, and otherwise that of the
slot being estimated, from its arrival until its context leaves. It is busy
for ``STATUS.idle`` while either sequencer holds a slot and while the output
queue holds symbols, which can still hold the tail of a stream after the
stream sequencer went idle. A context or symbol on offer at the output
counts as watchdog progress, taken or not, because the stage that stopped
is further down. This includes a symbol held during the burst read, which
also stops the read.

Every output of pbd_estim is driven straight from a register. The registers
take the next states of both sequencers, which the unit derives from the
same transitions, so each output matches the states of the cycle it is seen
in. Filtered samples enter through a one-word hold register whose ready is a
flop. A beat passes straight through while the register is empty, so the
reads see no extra latency, and waits there when it is not taken, which
leaves a bubble on the input after it. Symbols leave ``pbd_estim_interp``
through a two-entry register slice (``pbd_skid``) behind its output queue.
The outputs are listed below.

==================== ===================================== ====================
Output               Register                              Timing
==================== ===================================== ====================
``ctx_ready_o``,     ready and valid flags                 match the states of
``ctx_valid_o``                                            their cycle
``rd_req_valid_o``,  request flag and the fields of the    match the states of
``rd_req_o``         read the port offers next             their cycle
``fs_ready_o``       ready of the hold register            low while a beat
                                                           waits there
``protect_o``        pointer register                      matches the states
                                                           of its cycle
``stat_o.busy``      busy register, with the symbols       never low while a
                     queued                                slot is held
``flush_wait_o``     wait register, set with the flush     matches the states
                     of its cycle                          of its cycle and the
                                                           flush of the cycle
                                                           before
``rd_cancel_o``      cancel register                       one cycle after its
                                                           cause
``stat_o.progress``  progress register                     one cycle after the
                                                           event
==================== ===================================== ====================

Assertions check each flag against the states it stands for
(``front_request_in_state``, ``valid_in_state`` and
``protect_matches_state``). The protect pointer must not lag, because
pbd_ingest drops a slot only while it is protected in the drop cycle, and a
late pointer would let a drop reach a slot whose reads have just ended. A
cancel reaches pbd_ingest one cycle after its cause. The read it ends is
still open there, because the sequencer that cancels waits for the cancel
beat before it can offer another read on the port. A cancel in the cycle of
a request's own handshake therefore now ends that read, where pbd_ingest had
ignored it while the request was not yet open. ``flush_wait_o`` follows the
flush by one cycle, as the flags of pbd_track and pbd_demap do (section
3.1).

The parts of pbd_estim that are laid out alone (section 7) meet only the
logic of the unit, so a port of a part whose path needs it takes the bound
of that logic instead of the unit bound, in ``syn/ports/<part>.tcl``. The
bounds are listed below, relative to the ideal edge of ``clk_i``. Every
other port of a part keeps the unit bound.

==================== ========================= ======= ================================
Part                 Port                      Bound   Logic on the unit side
==================== ========================= ======= ================================
pbd_estim_timing     ``segs_i`` in             2.5 ns  select in the solver after flops
pbd_estim_timing     ``mul_a_o``, ``mul_b_o``  1.2 ns  operand select into registers
                     out
pbd_estim_timing     ``done_o`` out            6.2 ns  one gate into ``start_i`` of
                                                       pbd_estim_points
pbd_estim_uw         ``mul_a_o``, ``mul_b_o``  1.2 ns  operand select into registers
                     out
pbd_estim_points     ``start_i`` in            5.0 ns  ``done_o`` of pbd_estim_timing
                                                       and one gate
pbd_estim_interp     ``sample_valid_i`` in     4.9 ns  tag compare, drop and flush
pbd_estim_interp     ``idle_o`` out            1.4 ns  stream sequencer and status
                                                       registers
pbd_estim_seg        ``sample_valid_i`` in     5.0 ns  tag compare, drop and flush
==================== ========================= ======= ================================

An input bound is the time by which the unit settles the port, and an output
bound is the time the unit needs after it, each taken from ``make synth
TOP=pbd_estim`` with an ideal clock plus clock insertion or wire. The two
sample valids settle later than the unit bound because they follow
``drop_i`` and ``flush_i`` through the tag compare, and ``done_o`` of the
timing part reaches a port of another part, so its bound leaves that part
the time its own bound assumes.

While a read waits for samples that have not yet been written, every move of
the write counter counts as progress for the watchdog of pbd_estim. The end
of the read (its start, length and filter tail) and its comparison with the
write counter take three registered steps, because the sum and the difference
are 48 bits wide, so the first three cycles of a read count no such progress.

The budget of 1,500 cycles counts from the arrival of the postamble. The
unique word is read only after the preamble estimate, and the preamble read
starts only once pbd_detect hands the slot over, so the longest time in
pbd_estim is that of a burst whose postamble is already written when its
preamble read ends. The unit test serves every read from samples that are
already written, so every burst it runs is that case. It measures the time
from the end of the preamble read to the estimate and checks it against
1,500 cycles for each preamble length. For a short burst whose postamble
arrived earlier, the time from that arrival is longer by the detection
search and the preamble read, which the Pawcatuck-BDM Known Issues,
section 4, lists. The results of ``make run-estim_unit`` are given below.

===== ====== ======================================
P     Bursts Cycles from the preamble read, at most
===== ====== ======================================
32    67     1,127
64    38     946
96    4      1,052
128   61     1,186
===== ====== ======================================

These figures include the wait of the unique-word read behind the burst read
of a short slot before it. From the last preamble sample to the unique-word
read takes at most 856 cycles with that wait, and the estimate is complete
at most 276 cycles after the last unique-word sample. The rest is the
unique-word read. The time goes to the lag products, the vectorings (eight
for the preamble and four for the unique word), the timing ratios with
their interpolation products, the on-time passes (the preamble pass
mostly overlaps the refined frequency and phase), the block rotation and
division of the postamble gate and the refinement with its two divisions.
Every step but the passes shares the one multiplier and the one iterative
CORDIC.

The RMS errors below were measured by ``make run-estim_unit`` on six
1,000-symbol bursts with P = 128 at 15 dB.

============== ==================================
Quantity       RMS error
============== ==================================
Timing         2.31 / 256 symbol
Frequency      0.41 / 65,536 cycle per symbol
Phase          98.7 (pi is 32,768)
============== ==================================

The testbench also checks that the estimates carry no bias. For every burst
at 0 dB or more it takes the error of the timing, frequency and phase
reports against the values sent, and for each preamble length it compares
the mean error over the n bursts with five times sqrt(sum of sigma_i^2) / n
plus one step of the field. Here sigma_i is the standard deviation that the
Cramer-Rao bound gives for burst i, with the formulas and known symbols of
the Pawcatuck-BDM Interface Specification, section 4.5. The phase at symbol
0 uses the data-aided variance (1/L + m^2/S) / (2 rho) over the symbols of
the frequency estimate. For an unbiased estimator at the bound, the mean of
n independent errors is Gaussian with a standard deviation of
sqrt(sum of sigma_i^2) / n, so it exceeds five of them on fewer than one run
in a million. An estimator somewhat worse than the bound still passes, and
the step covers the rounding of the report and of the value sent. The test
runs at roll-off 0.2 (``make run-estim_unit``, coefficient set 2) and 0.35
(``make run-estim_set3``, set 3). The figures of ``make run-estim_unit`` are
listed below as mean, RMS and allowed mean, in steps of each field.

====== ====== ======================== ===================== ======================
P      Bursts Frequency (2^-16)        Timing (1/256)        Phase (pi is 32,768)
====== ====== ======================== ===================== ======================
32     20     0.00, 26.19, 21.37       -0.35, 3.47, 4.51     7.8, 402.2, 407.0
64     38     1.74, 11.05, 9.49        0.42, 3.45, 3.65      -52.2, 356.2, 325.4
96     4      0.25, 2.18, 4.47         -2.25, 3.50, 6.64     -28.8, 154.2, 422.8
128    51     -0.35, 3.55, 3.62        0.29, 3.91, 4.37      6.7, 339.4, 272.8
====== ====== ======================== ===================== ======================

The RMS drift errors below were measured by ``make run-estim_unit`` in
2^-22 units (4.19 is 1 ppm). The floating-point model of the unit test gives
the same figures within one unit. On short bursts the drift is dominated by
the timing error of the unique word, of which 14 symbols enter the estimate.
The groups hold 3 to 10 bursts, too few for an RMS, which the campaign
below measures.
The test also checks every burst at 0 dB or more against the drift bound of
the Pawcatuck-BDM Interface Specification, section 4.5, and the largest error
on the 4,096-symbol bursts at plus and minus 50 ppm was 26 against a bound
of 54.

=========================================== ========== ================
Bursts                                      Offset     RMS drift error
=========================================== ========== ================
4,096 symbols, P = 128, 20 dB, 5 bursts     +50 ppm    14.6
4,096 symbols, P = 128, 20 dB, 5 bursts     -50 ppm    14.4
4,096 symbols, P = 128, 20 dB, 3 bursts     0          21.3
1,000 symbols, P = 128, 15 dB, 6 bursts     0          100.2
1,000 symbols, P = 32, 15 dB, 8 bursts      0          92.6
300 symbols, P = 64, 15 dB, 6 bursts        +50 ppm    278.6
300 symbols, P = 64, 15 dB, 6 bursts        -50 ppm    158.4
=========================================== ========== ================

On the 4,096-symbol bursts at plus and minus 50 ppm, the RMS error of the
last 64 symbols after a common rotation (0.10 to 0.12 at 20 dB, measured by
``make run-estim_unit``) is within 0.011 of the model's.

``make run-estim_accuracy`` measures the timing and drift estimates against
the bounds of the Pawcatuck-BDM Interface Specification, section 4.5, at all
four roll-offs. Each error is taken against the unrounded value sent and
divided by the Cramér-Rao standard deviation behind the bound of its burst,
with one step squared over 12 added to the variance for the rounding of the
report. The RMS of these ratios per group is listed below for the RTL and, in
parentheses, for the floating-point model of the unit test on the same
bursts, together with the number of reports beyond the bound.

======== ============================= ====== =========== =========== ======
Roll-off Bursts                        Number Timing      Drift       Beyond
======== ============================= ====== =========== =========== ======
0.05     4,096 symbols, P = 128, 20 dB 48     1.20 (1.20) 1.21 (1.21) 0, 0
0.05     500 symbols, P = 64, 30 dB    96     1.11 (1.13) 1.29 (1.29) 0, 0
0.05     1,000 symbols, P = 128, 12 dB 64     1.08 (1.09) 1.15 (1.15) 0, 0
0.1      4,096 symbols, P = 128, 20 dB 48     1.18 (1.18) 1.37 (1.37) 0, 0
0.1      500 symbols, P = 64, 30 dB    96     1.04 (1.02) 1.22 (1.22) 0, 0
0.1      1,000 symbols, P = 128, 12 dB 64     1.21 (1.21) 1.29 (1.29) 0, 0
0.2      4,096 symbols, P = 128, 20 dB 48     0.78 (0.82) 1.24 (1.24) 0, 0
0.2      500 symbols, P = 64, 30 dB    96     0.99 (1.01) 1.01 (1.01) 0, 0
0.2      1,000 symbols, P = 128, 12 dB 64     1.40 (1.39) 1.14 (1.14) 0, 0
0.35     4,096 symbols, P = 128, 20 dB 48     1.13 (1.13) 1.26 (1.26) 0, 0
0.35     500 symbols, P = 64, 30 dB    96     1.00 (1.03) 1.24 (1.24) 0, 0
0.35     1,000 symbols, P = 128, 12 dB 64     1.06 (1.06) 1.12 (1.12) 0, 0
======== ============================= ====== =========== =========== ======

The RTL follows its model within 0.04 in every group, and no report lies
beyond its bound. Five groups exceed the RMS margin of 1.25 of the test,
which the Pawcatuck-BDM Known Issues, section 1, list. The drift is limited
by the 16 symbols of the unique word. At high Es/N0 the data symbols ahead
of it still reach its points through the interpolation error and the
intersymbol interference of the 33-tap filter, and at roll-offs 0.2 and
0.35 its on-time points carry less timing information than the bound
counts, even with the points off time.

``make run-estim_bounds`` checks the frequency, timing and drift reports of
29 bursts at 25 to 33 dB on coefficient sets 0 and 1 (five fixed cases and
24 random ones, seed 8) against their bounds, with the refinement rule
deciding whether the frequency bound counts the postamble. None is beyond
a bound. A burst of N = 572 and P = 64 at 26.6 dB on set 0, for which the
frequency bound counts the postamble (1.90 in 2^-16), reports 1125 for
1124.58 sent, and a burst of N = 257 and P = 128 at 32.5 dB on set 1
reports 886 for 885.39 sent against a bound of 2.08.

3.7 pbd_track
-------------

pbd_track handles its slots with a state machine (idle, run, abort, drain),
and phase-corrected data symbols leave through a four-entry output queue. It
contains five submodules.

* ``pbd_track_input`` counts the burst symbols, marks the known ones
  (preamble, pilots, unique word) with their block boundaries and anchor
  centres, and holds every symbol after the preamble in an 80-entry look-ahead
  queue. The queue stores symbols only. The marks of its head are counted
  again at the output, because every symbol after the preamble enters the
  queue in order. 80 entries hold the longest segment that waits for its
  closing anchor (59 data symbols and the unique word) with room for the
  anchor latency.
* ``pbd_track_stats`` removes the known symbols and sums blocks of 16 symbols
  (preamble and unique word) and of 4 (pilots), with the coherent power of
  each block and the totals. Block ends are at least two cycles apart, so one
  multiplier squares the I and then the Q sum of a block.
* ``pbd_track_est`` works in the log domain with 128-entry logarithm and
  power tables, without a divider. From the preamble it sets the gain that
  puts a unit-energy point at 4,096 and the normalized noise variance
  (``ctx.trk.nvar``, noise variance over squared amplitude, Q2.14). At the
  slot end it forms Es/N0 in Q7.8 over every full known block, floored at
  -30 dB. Its three products come from one shift-and-add multiplier at one
  bit per cycle, 20 cycles each, which adds about 20 cycles before the first
  data symbol and about 60 at the slot end. The logarithm takes two pipeline
  stages, and the steps that read it are counted from that latency.
* ``pbd_track_anchor`` takes the block phases of the preamble end, every
  pilot block and the unique word from a vectoring CORDIC, chains them, and
  queues the interpolation segments between neighbouring anchors. The CORDIC
  runs one of its 14 iterations per cycle, because anchors arrive at least 16
  symbols apart. The segment queue holds the slope, and the start offset and
  step are formed from it by shift and add.
* ``pbd_track_loop`` applies the gain, interpolates the phase between anchors
  and runs the decision-directed second-order loop with the gains of
  ``SH_LOOP_GAIN``, widened at the start of a burst without pilots. The
  error of a symbol is folded in when the symbol three later issues. The
  loop also makes the unique-word decisions.

The loop recursion takes four cycles per symbol, so a symbol issues only in
the first cycle of a four-cycle frame and every step has a fixed phase. Three
multipliers and one wide adder serve all steps, as the table below shows. The
pair also squares the APSK ring threshold while the loop waits for the
preamble estimate.

======= ================================== =============================== ======================
Phase   Multiplier pair and adder          Third multiplier                Other steps
======= ================================== =============================== ======================
0       error products, rotated Q sum      gain of the Q component         issue, I magnitude
1       squares of the rotated symbol,     loop error times kp             sine and cosine,
        error sum                                                          output, I sector
                                                                           products
2       first rotation products,           loop error times ki             gain intake, Q sector
        squared magnitude                                                  products, loop step
3       second rotation products, rotated  gain of the I component         decision, loop update
        I sum
======= ================================== =============================== ======================

The rotated symbols and the phase error are rounded half up. The wide sum is
clipped with one fraction bit kept, and a 16-bit increment adds the fraction,
so no stage holds more than one add above 16 bits.

Without pilots only the loop removes the frequency error that the preamble
estimate leaves, and that error may reach the bound of the Pawcatuck-BDM
Interface Specification, section 4.5. At P = 32 and 16 dB the bound is 113 in
2^-16, a phase walk of half a cycle in 290 symbols, and the postamble refines
the estimate only in bursts of up to about 190 symbols. The gains of
``SH_LOOP_GAIN`` are set for tracking, and at their reset values they do not
pull in such an error on 16APSK. A burst without pilots therefore starts the
loop at acquisition gains of 2^-4 (proportional) and 2^-10 (integral), a
natural frequency of 1/32 per symbol with damping 1, and every 256 symbols
halves the proportional gain and quarters the integral gain, which halves
the natural frequency at the same damping. Where a register gain is larger,
it is used instead. With pilots the anchors remove the frequency error every
64 symbols, and the register gains apply throughout. The gains of a frame are
registered at its issue, from the count of symbols issued since the
preamble.

16APSK whose preamble Es/N0 is below 13 dB (``ctx.trk.nvar`` above 821)
starts the schedule later, by one stage for each 32 preamble symbols beyond
the first 32, so that such a burst with P = 128 starts at a natural
frequency of 1/256. Near its decoding point the wrong decisions of 16APSK
drive the integral path of the wide loop, and its phase walks into a slip
even without a residual. The bound of ``freq`` falls as P^-1.5, so the later
start narrows the loop no faster than the residual it must follow. Other
constellations, and 16APSK from 13 dB up, where the wide loop holds the
residuals up to the bound (``make run-track_pullin_long``), keep the first
stage. The results of the tracking testbench at P = 128 are listed below as
the worst 64-symbol mean phase error after the first 256 data symbols, with
residuals in Cramér-Rao deviations of the preamble estimate (N = 895, reset
gains, eight bursts per residual at 5.8 dB and four at 10 and 12 dB, half
of either sign). They come from probes with the stimulus format of ``make
run-track_pullin`` outside ``make test``.

========= ========= ============== ============== ==============
Es/N0     Start     Residual 0     1 sigma        2 sigma
========= ========= ============== ============== ==============
5.8 dB    first     20 to 126 deg  22 to 120 deg  31 to 121 deg
5.8 dB    late      5 to 13 deg    25 to 45 deg   56 to 79 deg
10 dB     first     9 to 56 deg    8 to 124 deg   8 to 142 deg
10 dB     late      5 to 8 deg     17 to 21 deg   33 to 45 deg
12 dB     first     3 to 9 deg     4 to 34 deg    5 to 137 deg
12 dB     late      4 to 6 deg     9 to 12 deg    18 to 35 deg
========= ========= ============== ============== ==============

Without a residual the late start keeps the error within 13 degrees, where
the first stage reaches 126 degrees at 5.8 dB and 56 degrees at 10 dB. At two
deviations the late start lags by up to 79 degrees, and the first stage
reaches up to 142 degrees. On 16 bursts of the pilots-off code with
P = 128, N = 895 and A = 485 at 5.8 dB, the floating-point receiver failed
13 with the first stage and 1 with the late start.

The loop pulls the error in, rather than the specification rejecting long
bursts without pilots. A length limit would have to follow the reach of the
postamble, which at 16 dB ends at about 190 symbols for P = 32 and 510 for
P = 64, and so would bar most 8PSK and 16APSK bursts without pilots. The
wider loop costs a shift and a comparison per gain. The acquisition gains
were chosen with a symbol-level model of the loop and its four-symbol delay.
A natural frequency of 1/16 lost lock on QPSK at 2 to 4 dB, and the gains
0x0400 and 0x0010 (natural frequency 1/64) did not pull in an error of 1e-3
cycle per symbol on 16APSK at 14 and 17 dB. The floating-point receiver
applies the same schedule. ``make run-track_pullin`` measures the range that
the loop pulls in at P = 32 against the bound of ``freq``, and 16APSK at
15 dB falls short of it (Pawcatuck-BDM Known Issues, sections 1 and 4). In ``make run-track_apsk_dd`` (16APSK without
pilots, reset gains, residual frequency up to 1e-4 cycle per symbol) the
worst 64-symbol mean phase error is 2.7 degrees against the limit of 8, and
was 7.6 degrees with the register gains alone.

The context leaves once the preamble estimate is done, ahead of the first data
symbol, carrying the gain and noise variance. The Es/N0, ``uw_errors`` and
``uw_ok`` ride on the last beat. Only data symbols are passed on.

Two slots can be in the stage at once. When the stream of a slot has ended,
its slot-end estimate is done and its last anchor segment has gone to the
loop, the next context is taken. Its preamble passes through the statistics,
the estimator and the anchor CORDIC while the loop and the output finish the
slot before, and its later symbols wait until that slot has sent its last
beat. Its context is then presented. The loop reads a copy of the gain that
stands still meanwhile and keeps the modulation, bank and data length of its
own slot. After the change of slot its run input stays low for six cycles, so
that it squares the ring threshold of the new slot's bank before the first
symbol. A drop in the next preamble becomes the reason on the next context. A
flush abandons both slots, the one in the loop with an end beat and the next
one as a flushed context (section 9.3 of the Pawcatuck-BDM Interface
Specification). A slot whose stream has ended can therefore be flushed until
its last beat has left.

Without the overlap, back-to-back bursts with pilots on and 49 to 60 symbols
in their data region took up to 4.11 cycles per symbol in
``make run-track_pilots``, because their data symbols wait for the unique-word
anchor. The overlap takes the preamble and its estimate off the time between
two slots.

Every output of pbd_track comes straight from a flop. The context and the
symbol inputs each pass a two-entry register slice (``pbd_skid``, section
3.12), so ``ctx_ready_o`` and ``sym_ready_o`` are flops and both streams
reach the stage one cycle after they are taken. The output queue is followed
by a third slice, which the credits of the loop do not count. ``stat_o`` and
``flush_wait_o`` leave one cycle late, and an item in a slice counts as held
by the stage.

A context that waits in its slice during a flush is marked there. pbd_estim
handed it over with reason NONE, so its stream is still to come and ends with
a marker. pbd_track takes a marked context only when idle, never as the next
slot of the overlap, and handles it as one taken during the flush: the
context leaves with reason FLUSH and the stream is drained up to its end,
even if the flush has ended meanwhile. The flush may end while such a context
waits, as it may for the other items of a stage that drives
``flush_wait_o``.

The parts ``pbd_track_input`` and ``pbd_track_loop`` keep paths from inputs
to outputs (the symbol take and the known-symbol marks, and the entry take
of the loop), and take per-port bounds from ``syn/ports/pbd_track_input.tcl``
and ``syn/ports/pbd_track_loop.tcl``. The figures come from ``make synth`` of
pbd_track with its hierarchy kept, at an ideal clock. An input driven from a
flop of the unit adds 1.2 ns of clock insertion and 0.2 ns of wire to its
arrival there, and one driven from an input port of the unit the wire
alone. The latest inputs are the clears and loads of pbd_track_input (up to
5.9 ns), which wait for ``flush_i`` and the slot end, and the segment offset
of the loop (8.1 ns), which the anchor unit forms by shift and add behind its
segment queue and the loop registers at once. The run input of the loop
arrives at 4.6 ns, and its path into the multiplier pair needed 6.98 ns more,
so the pair selects the ring-threshold square by a registered copy of
``run_i``.

3.8 pbd_demap
-------------

``pbd_demap_core`` takes one symbol every four cycles and visits four of the
16 candidate points in each cycle. Two multipliers form one product pair per
cycle. The first two cycles correlate with the 45 degree points at weights 2
and 3. Each of the last two takes one product pair of the 15 and 75 degree
families, whose sum serves one family and whose difference the other. A
cycle gives four metrics, and eight running maxima, one per bit and value,
keep the larger of their own value and the best candidate of the cycle. The
maximum does not depend on the order in which the points are visited. A
metric is 2c less the ring offset, and a negated one is formed as ~(2c) less
the offset less one, so that each takes one adder.

After the fourth cycle the four metric differences are formed in one stage,
because the running maxima are taken over by the next symbol in the
following cycle. One multiplier then scales the differences and one stage
rounds and saturates them, one bit per cycle. The last flag, the modulation
and the end results of each symbol wait in a four-entry FIFO, which also
counts the symbols in flight. The LLRs of a symbol leave 15 cycles after it
is taken.

``pbd_demap`` sets up each slot in eleven cycles with one multiplier. It forms
in turn the amplitude times the noise variance, the squared ring radii, the
four correlation weights, the two ring offsets (and each less one) and the
scale from ``SH_LLR_SCALE`` and a 128-entry reciprocal table of the
amplitude times the noise variance. The operands of each step are registered, and the product is
stored in the next step. Qm LLRs per beat leave through an eight-entry output
FIFO and a two-entry port queue (``pbd_slice``), which keeps the FIFO read
multiplexer off the port. One LLR LSB is 0.25 nat at a scale of 1.0. For pi/2-BPSK the parity of
the data index stands for that of the burst index, which is equal because P
is even and pilot blocks hold four symbols.

Every output of pbd_demap is driven from a flip-flop. The two readies, the
busy flag and ``flush_wait_o`` are set from the next state of the slot
control, and the symbol ready also from the next ready and occupancy of the
core and the next FIFO count. The symbol ready therefore cannot drop for a
flush that starts in its own cycle. A symbol taken in that cycle enters the
core as usual, and the abort clears it one cycle later, or, if it is the last
of its slot, the slot ends normally as it would have one cycle earlier. The
progress flag counts a context or symbol taken one cycle late.

``make synth TOP=pbd_demap`` gives the figures below. Multipliers are counted
from the Booth mapping messages of the Yosys log.

=================== =============
Quantity            Value
=================== =============
Cells               21,302
Flip-flops          2,675
Multipliers         4
Area                324,188 um2
Worst setup slack   +2.41 ns
=================== =============

The worst path runs from the scale bit register through the multiplier into
the scaled LLR product.

3.9 pbd_rrec and pbd_llr_store
------------------------------

pbd_rrec handles one slot at a time and fills one LLR buffer per code block.
Its state machine steps through idle, setup, allocate, clear, data, close,
block push, discard and slot end. In setup it derives the symbols of a block
from E_r of block 0 (``code.e``) and Qm. For Qm of 1, 2 and 4 this is a
shift. For Qm = 3 it is the product with the inverse of 3 modulo 2^13, which
gives the exact quotient because E_r is a multiple of Qm. The product has a
stage of its own. Blocks from ``code.e_split`` on take one symbol more.

For each block pbd_rrec takes a free buffer, alternating between the two, and
clears its 52 rows at one row per cycle. Filler lanes are set to +127, and so
are the first ``code.known`` lanes of row 0 in block 0, which hold the known
bits. Row 0 lies in the first 2Zc columns, which are never transmitted, so no
cursor writes the known bits afterwards. In parallel, ``pbd_rrec_start``
computes the start position of each cursor from the symbols of the block by
shift and subtract, in about 22 cycles per cursor.

Each of the four cursors (``pbd_rrec_cursor``) serves one interleaver row, so
Qm of them are used. A cursor steps through the circular buffer, wrapping at
Zc and Ncb and skipping the filler run, and collects a row segment.
``pbd_rrec_rmw`` takes completed segments, lowest cursor first, and adds each
into its buffer row with a saturating read-modify-write. The read leaves from
a register in the cycle after the segment is picked and returns two cycles
later. A segment whose row is written in the cycle that its read would leave
waits one cycle, because the two-port macro leaves a read of the row written
in the same cycle undefined, so the word read already holds every write
issued up to the cycle before the read. Only the sums written in the
two cycles after the read can be missing from it, and these two are
forwarded to an update of the same row. The ECC flags of a forwarded read are
dropped.

The buffer has one row per column of base graph 2, rows 0 to 51, and every
cursor wraps from row 51 back to row 2. For base graph 2 that is the end of
the circular buffer (Ncb = 50 Zc). The buffer of a base-graph-1 code is
66 Zc long and would end at row 67, but pbd_plan refuses any code whose bits
pass row 51 (section 3.2), and a base-graph-1 code ends by row 34. Such a
block therefore never reaches the wrap. The assertion ``bg1_inside_rows``
checks every accepted base-graph-1 context for E_r + F <= 50 Zc with the
largest E_r, and ``row_inside_buffer`` in ``pbd_rrec_start`` checks every
cursor start row.

When the last beat of a block has drained, pbd_rrec pushes a block job
(``pbd_dec_job_t``) with the buffer and the block index into the decoder
queue. The next block waits in allocate until a buffer is free, and its beats
wait with it, so the stall backs up through pbd_demap into the sample buffer.
After the last block pbd_rrec pushes the slot-end item, which holds no buffer
and carries the final context: reason, end-of-slot results and ECC flags.
``llr_zero`` is set on a block job whose channel LLRs were all zero and on the
slot-end item if any block had only zero LLRs. A context that arrives with a
reason gives only its slot-end item.

The items pushed for one context are listed below.

=========================== ================================== ==============
Case                        Block jobs                         Slot-end item
=========================== ================================== ==============
Slot filled                 blocks 0 to ``code.cb_last``       reason NONE
Context with a reason       none                               that reason
Dropped last beat           every block completed before the   drop reason
                            dropped beat
Drop of the slot on         every block whose last beat was    drop reason
``drop_i``                  taken before the drop, flushed if
                            not yet pushed
Flush                       every block whose last beat was    FLUSH
                            taken before the flush started,
                            flushed if not yet pushed
=========================== ================================== ==============

A drop on ``drop_i`` names the slot by its sequence number. A block being
filled is abandoned and its buffer released. A block whose beats have all
been taken is pushed flushed, without its buffer, which pbd_rrec releases.
The remaining beats are swallowed up to the last. A flush does the same,
except that the flush itself returns both buffers.

Every output of pbd_rrec comes straight from a flop. ``ctx_ready_o`` is the
idle state of the next cycle, registered. The LLR beats enter through a
two-entry register slice (``pbd_skid``, section 3.12), so ``llr_ready_o`` is
a flop, and the beats reach the sequencer one cycle later than they are
taken. The slice can take the first two beats of a slot while the buffer is
still being cleared. The decoder queue push is registered and built from the
next state of the sequencer. A flush or a drop that arrives while an item is
offered therefore reaches that item only in the next cycle, and a block job
pushed in the first cycle of a flush, or in the cycle of a drop of its slot,
still names its buffer. pbd_llr_store marks such a job on the way (below), so
the buffer stays with rate recovery and pbd_rrec releases it as before.
``stat_o`` leaves one cycle late. Each cursor keeps the segment end of its
current position in a register, which it sets at the load and at every step,
so the stall of the beat intake starts at a flop.

The part pbd_rrec_cursor has no path from an input to an output.
``syn/ports/pbd_rrec_cursor.tcl`` gives its step, load and kill inputs an
input delay of 4.4 ns and its close input 3.5 ns, because pbd_rrec gates
them with ``flush_i`` and with the sequence-number compare of ``drop_i``.
The other ports keep the bounds of section 7.2.

pbd_llr_store holds the two buffers and one owner bit per buffer. Each buffer
is a ``pbd_llr_buffer``, a ``pbd_ecc_ram_1r1w`` of fixed size, so that one
layout serves both in the layout in parts (section 7.4). The owner bit
steers the buffer's ports to rate recovery or the decoder. A buffer returns
its checked row one cycle after the read, unregistered (``OUT_STAGE`` of
the wrapper cleared), and the store selects the buffer for each port and
registers the row there, so a read is answered two cycles after it on the
port that made it. Every output of the store is a register.
A blocked access gets no response and trips an assertion. Ownership passes to
the decoder when a block job with a buffer is pushed into the decoder queue,
and back to rate recovery on a release from pbd_ldpc. Until both RAM clears
finish, the owner output shows both buffers taken. A double-bit error reads
as zero in the lanes of its 64-bit word and is repaired by the owner's next
write of that row. The decoder's response (``pbd_llr_dec_rsp_t``) also marks
each such word in ``erased``, one bit per code word.

The decoder queue holds block jobs and slot-end items in push order. It is
kept in registers so that a flush or a drop can edit it in place. A flush
returns both buffers in one cycle, marks every queued block job flushed and
without a buffer, and gives every queued slot-end item with reason NONE the
reason FLUSH. A drop marks the queued block jobs of its slot flushed and
returns their buffers in the same cycle. A block job pushed in the cycle of
a flush start, or of a drop of its slot, is marked on the way in
(``flush_start_push_marked`` for the flush start).

The item on offer to pbd_ldpc is a register loaded from the next state of
the queue head, so it shows a flush or a drop from the cycle after it on. An
item taken in the cycle of a flush start or of a drop of its slot therefore
leaves as it stood. pbd_ldpc sees the same flush or drop and does not decode
it. In a flush start the flush has already returned the buffer, and
pbd_ldpc releases none and reports the slot flushed. A block job taken with
its buffer in the drop cycle of its slot is handed to pbd_ldpc with the
buffer, which pbd_ldpc releases in the cycle after as a job taken but not
decoded. The store counts the buffer as held by the decoder from the pop
on, so it accepts that release in the cycle of the pop or later. A job
that pbd_ldpc has already taken keeps its buffer until pbd_ldpc releases
it.

Every buffer goes back to rate recovery exactly once, from the unit that
holds it when its block ends. The ``ctx.buf_valid`` bit of a job tells
whether the job holds a buffer, and a unit that takes the buffer back from a
job clears the bit on that job, so a job marked ``flushed`` never holds one.
The cases are listed in the table below.

=============================== ============= ================================
Case                            Returned by   When
=============================== ============= ================================
Block decoded                   pbd_ldpc      release once the hard decisions
                                              are collected
Job taken with a buffer but not pbd_ldpc      release in the cycle after the
decoded (reason other than                    job is taken, without a read
NONE, or taken in the drop
cycle of its slot)
Running job of a dropped slot   pbd_ldpc      release in the cycle after the
                                              job is abandoned
Queued job of a dropped slot    pbd_llr_store in the drop cycle
Block of a dropped slot still   pbd_rrec      the owner bit never passes to
in rate recovery, or pushed in                the decoder, and pbd_rrec ends
the drop cycle                                its own hold with a release
Flush                           pbd_llr_store both buffers in the flush start
                                              cycle
=============================== ============= ================================

pbd_ldpc therefore releases only the buffer of a job that it took with
``buf_valid`` set, and never after a flush start, because the flush has
already returned both buffers. A release decided in the cycle before a flush
start reaches the store in the start cycle, where the decoder still holds
the buffer and the flush takes precedence. The store ignores a release of a buffer that the
decoder does not hold, and such a release outside a flush trips the
assertion ``ldpc_release_stray``. A release from pbd_rrec changes no owner
bit, because rate recovery already owns that buffer.

The queue holds four items. Two buffers allow at most two block jobs with a
buffer between rate recovery and the end of a decode. With the decoder on the
last block of one slot, the queue can hold that slot's slot-end item, the
block job and slot-end item of the next slot and, once the decoder releases
its buffer, the first block job of the slot after. Rate recovery therefore
never waits on the queue with a buffer free while every slot carries data
that is decoded. Items without a buffer take entries too: one slot-end item
for a slot without data, and up to one flushed block job and a slot-end item
for a dropped or flushed slot. Three such items behind a running decode fill
the queue, and a fourth waits while a buffer is free.

A block's clear cannot start while the previous item waits on a full decoder
queue.

The watchdog sees pbd_rrec busy while it holds a slot, except while it waits
for a free buffer or for room in the decoder queue. Those waits end only when
the decoder moves on, and a decoder held by pbd_out behind a full report
ring can keep them going past the watchdog limit.

The store gives two idle outputs. ``idle_o`` is 1 when both buffers belong to
rate recovery and the decoder queue is empty, and feeds ``STATUS.idle``.
``flush_idle_o`` is 1 when both buffers belong to rate recovery, whatever the
queue holds, and feeds the flush end. A flush marks every queued item in its
start cycle and every item pushed while it lasts, so a queued item then holds
no buffer and needs no decode. pbd_ldpc passes such items on without a
decode, so behind a held pbd_out they wait for ring room and nothing else.
Every block job that pbd_rrec pushes after the first cycle of a flush is
already marked flushed (``push_marked_in_flush``), and one pushed in that
cycle is marked on the way, so no buffer enters the queue during a flush
and ``flush_idle_o`` is 1 from the cycle after the flush start to the flush
end (``flush_idle_in_flush``).

Flushed items can stay queued after the flush end. A slot that restarts after
the flush is pushed behind them and cannot overtake them, because the queue
keeps push order. Its first block job takes a buffer that the flush returned,
and the flushed items ahead of it hold none, so no buffer is released twice.
A drop passes over flushed items, and a second flush marks them again with
no effect. The same holds for the item that pbd_rrec may still be waiting to
push when the flush ends, because the flush has already marked its context
and its abandon flag. A stage before pbd_rrec that holds only flushed or
finished items while pbd_rrec waits to push stays busy, but drives
``flush_wait_o`` and so does not hold the flush open (section 3.1).

3.10 pbd_ldpc
-------------

pbd_ldpc is a 128-lane row-layered normalized min-sum decoder that processes
one circulant per cycle. A job is one code block in one LLR buffer. Its
controller steps through setup, decode, a final check, collection and output.
Slot-end items and block jobs that are not to be decoded go straight to the
output without setup. The layer count of a job is held between the four core
layers and the largest for its base graph. The iteration limit comes from
``SH_DEC_CTRL`` of the job's epoch. The top module holds this controller, the
read pipeline and the final syndrome pass, and the blocks below do the rest.

* ``pbd_ldpc_rom`` holds the base-graph columns and shifts of both graphs and
  all eight lifting sets, generated from Tables 5.3.2-2 and 5.3.2-3 of TS
  38.212, with the column order within each layer chosen to shorten stalls.
* ``pbd_ldpc_shift`` reduces every shift modulo Zc by conditional subtraction
  during setup and stores it in a SECDED table.
* ``pbd_ldpc_sched`` walks the layers and iterations over the base-graph
  table, issues at most one circulant read per cycle, and holds the column
  scoreboard and the credits of the Q buffer, the record queue and the
  collected rows.
* ``pbd_ldpc_rotate`` rotates a row cyclically within Zc lanes.
* ``pbd_ldpc_check`` holds the check messages in two SECDED RAMs (one sign bit
  per edge and lane, and per layer and lane a record of sign, position and the
  two smallest normalized magnitudes), and forms Q values and layer minima.
* ``pbd_ldpc_update`` holds the Q values in a SECDED buffer, updates the APP
  values with saturation, checks the hard decisions and writes the rows back.
* ``pbd_ldpc_stop`` checks the hard decisions of each iteration for early
  stop while the next iteration reads them, and keeps them for the payload.
* ``pbd_ldpc_pack`` packs the hard decisions of the first K' bits into 64-bit
  words, checks the block's CRC and hands the block result and payload to
  pbd_out.

Check messages are 7 bits wide (sign and a 6-bit magnitude), and their
magnitude saturates at 47. The 6-bit messages of the first design saturated
at 31 and cost about 0.7 dB on 16APSK rate 3/4, where the 6-bit channel LLRs
are often at their limit. The full 6-bit range is not used, because a
saturated APP value must keep its check messages saturated after
normalization (0.75 (127 - 47) = 60). With a limit of 63 a decode that runs
on after convergence, with early stop off, wears its APP values down and
fails.

Columns are LLR rows. The 21 base-graph-1 layers that the decoder runs end at
column 42, and base graph 2 ends at column 51, so the column scoreboard has
52 entries and a column number is 6 bits (``COLS`` and ``COL_W`` of
``pbd_ldpc_pkg``). The ROM generator stops on any column past 51.

A column scoreboard stalls a read of a column whose previous write is still
pending. An uncorrectable word in an LLR row read for decoding is handled at
the Q stage. The top module expands the ``erased`` bits of the response to
lanes and rotates them with the row through a second ``pbd_ldpc_rotate``. At
the read that finds the word, ``pbd_ldpc_check`` takes the previous message
as the Q value of those lanes. The top module then keeps the row, the edge of
that read and the erased words in one entry, and on every later read of the
row at another edge it marks the same lanes, whose previous messages the
check unit then treats as zero, as it does for every edge in the first
iteration. The entry is cleared when the row is read again at its own edge,
at the end of the decode and by a flush. Because the decoder writes each row
back after its layer, the word is repaired at that layer, and the entry
alone carries the erasure further. Zeroing the lanes alone, as the first
design did, leaves an APP value that goes on subtracting messages it no
longer holds. After convergence that acts as a channel value of about the
old APP with the opposite sign, and a decode at high Es/N0 can fail.

With early stop on, decoding ends after the first iteration whose hard
decisions meet every check. Those hard decisions are complete only when the
iteration has written its last layer, so ``pbd_ldpc_stop`` checks them while
the next iteration reads. The first decode read of a column in an iteration
returns the hard decisions that the column ended the previous iteration
with. The unit keeps them in a snapshot of the 26 columns that can sit in
more than one layer (the core columns of base graph 1, which cover those of
base graph 2), and later reads of the column in the same iteration take the
snapshot instead of the buffer, which earlier layers have overwritten. The
snapshot row is rotated with the APP row, and its parity is accumulated per
layer as in the final syndrome pass. When the last read of the iteration
finds every layer of the previous iteration satisfied, the decode is killed
in the next cycle and reports the previous iteration as its count, with
``syndrome_ok`` set. The rows that the later iteration has already written
are not restored, because the payload is collected from the snapshot, so
the collected hard decisions are exactly the checked ones. An
uncorrectable LLR word in a first read gives hard decisions of 0 to both.
A stop after iteration t takes nearly the time of t + 1 iterations, and
only iterations below the limit are checked this way. The snapshot holds 26
rows of one bit per lane in registers (3,328 bits at 128 lanes).

A kill clears the read pipeline, but up to two reads already issued to the
LLR store and the shift table still return, and the store counts their ECC
errors. Their flags are therefore taken from a two-cycle track of issued
reads that a kill does not clear, so that the slot carries every error that
a counter records. The next job clears the track.

A decode that reaches the limit ends there. The update unit marks an
iteration clean when it changed no hard decision and met every layer check.
A clean last iteration proves the final hard decisions and skips the final
pass, unless the decode read an uncorrectable LLR word, whose lanes read as
zero while the layers before it had checked the stored value. Otherwise a
final pass computes the syndrome of the final hard decisions. The buffer is
released once the hard decisions are collected.

The watchdog sees pbd_ldpc busy from setup to the end of collection, except
while a decoded job waits for ``pbd_ldpc_pack`` to hand the previous item to
pbd_out, because only pbd_out can hold it there. Every layer update, every
check row and every collected row counts as progress. During a flush every job
goes to the pass state, so pbd_ldpc is not busy from the cycle after the
flush start on (``flush_leaves_idle``). The
output ``idle_o`` is 1 only when the controller is idle and
``pbd_ldpc_pack`` holds no slot, so that ``STATUS.idle`` also waits for a
context that is passed straight on or still being sent to pbd_out.

The shift table is filled only when the base graph, the lifting set, Zc or
the layer count differ from those of the table in place. Every block of a
burst shares them, so only the first block of a burst pays the fill, and
later blocks start decoding one cycle after setup begins. For full base graph
2 the fill costs 207 cycles (``make run-ldpc_budget``, first and second block
of a burst). A flush or a reset marks the table empty, and so does any ECC
error that a decode reads from the table. A corrected word would otherwise
stay in place and flag every later slot with ``ecc_corrected`` until the
scrub reached it, and an uncorrectable one would give every later job a zero
shift at that edge.

A burst of one block (``cb_last`` 0) is checked with CRC24A over its K' bits.
Every block of a segmented burst is checked with CRC24B (polynomial
0x800063) over its K' bits, so the known zero bits at the start of block 0
are part of the check. Rate recovery writes those bits as +127 like fillers,
so they decode as zeros without special handling here.

A job is decoded only if it holds a buffer (``buf_valid``), is not a slot end,
is not marked ``flushed``, has reason NONE, meets no drop of its slot in the
cycle it is taken, and arrives outside a flush. Its buffer goes back by the
rule of section 3.9.

A drop (``drop_i``) whose sequence number matches the running job marks the
job. In the decode state the job is abandoned at the end of the next layer
(or at the end of the iteration, if that comes first), and in setup, the
final check or collection it is abandoned at once. The abandoning cycle kills
the pipelines, and the release leaves in the next cycle, so no read or write
of the buffer follows the release. A flush abandons the running job at once.

The link to pbd_out carries ``pbd_dec_item_t``, a context with the block
index and two flags. Every block job gives one item. A decoded block item
carries the block's syndrome flag, CRC flag and iteration count in
``ctx.dec``, adds the block's ECC events to the context's ECC flags, and is
followed by ceil(K' / 64) payload beats. A block that was flushed, dropped
or not decoded gives an item with ``decoded`` 0, ``ctx.dec`` cleared and no
beats. A slot-end item
(``slot_end`` 1) carries the context it came with, marked FLUSH if it arrives
during a flush. Items leave in the order the jobs came, so a slot end always
follows the blocks of its slot.

Every output of pbd_ldpc is driven straight from a register, so no path runs
from an input port to an output port. The registers behind the outputs are
listed below with the cycle in which each output follows its cause.

=================== ================================ ==========================
Output              Register                         Timing
=================== ================================ ==========================
``job_ready_o``     ready flag, from the next        matches the controller
                    controller state                 state of its cycle
``idle_o``,         from the next controller and     match the state of their
``stat_o.busy``     ``pbd_ldpc_pack`` states         cycle
``rd_o``            first read stage                 as before
``wr_o``            write stage of                   as before
                    ``pbd_ldpc_update``
``release_o``       release register                 one cycle after its cause
``ctx_o``,          sender of ``pbd_ldpc_pack``      each payload beat is read
``pay_o``                                            from staging when the one
                                                     before it is taken
``stat_o.progress`` output register                  one cycle after the event
``ecc_o``           output register                  one cycle after the event
``init_done_o``     output register                  one cycle after the last
                                                     RAM clear
=================== ================================ ==========================

``flush_i`` no longer gates the read, write and release ports in its own
cycle, so each of them can reach pbd_llr_store in a flush start cycle. The
store still holds both buffers for the decoder in that cycle and returns
them at its end, so the access is owned. The kill of the flush start clears
the read pipeline, the write stage and the release register, and no access
or release follows (``no_access_after_flush_start`` and
``no_release_after_flush_start``). A row written in the start cycle lands in
a buffer that pbd_rrec clears before it fills the buffer again.

3.11 pbd_out
------------

pbd_out takes the decoder's items in order. For a decoded block it first
loads the block's words into a 44-word staging buffer of flip-flops, without
ECC. Before the first block of a slot is written it waits for ring room and
sets the payload slot address, PAY_BASE plus the slot size from ``PAY_SLOT``
(512, 1,024 or 2,048 bytes, setting 3 taking 512) times the ring index. It
then writes the block's whole words through ``pbd_out_writer`` and waits for
every response. On the slot end it writes the last partial word, writes the
4-beat report and waits again, and then advances ``RPT_PROD`` and signals the
report and retire events. A slot with no written block waits for ring room on
its slot end and writes the report alone. ``pbd_out_writer`` keeps up to four
bursts outstanding, each within one 128-byte block. Write beats pass through
a two-beat queue (``pbd_slice``), so the W channel is driven from registers
and a beat is read from the staging buffer when it enters the queue. pbd_out
keeps the ten statistics counters that follow reports.

Every output of pbd_out is driven from a flip-flop. The two handshake
readies, the busy flag and the report and retire pulses are decoded from the
next state, so they keep the timing of the state itself. The AW valid and
length are set in the same way from the next address state and the next
count of outstanding bursts. The progress flag of ``stat_o`` and
``error_event_o`` are registered and reach pbd_ctrl one cycle after the
event, which the watchdog and the error flag tolerate because they only
count it.

``pbd_out_stage`` holds the staged block in stream order and merges it into
the payload. It keeps the count of payload bits placed so far and, in a
64-bit carry register, the bits of the last word that is not yet full. The
bits taken from a block are all K' bits for a single block. For a block of
a segmented burst they are the bits from position ``known`` up to K' - 24,
where ``known`` is nonzero only for block 0. At the start of a block the stage fixes one shift for the whole block from
the known count and the carry length. Output word j of the block is then one
64-bit window of staging words j and j + 1 (or j - 1 and j), with the carry
bits merged into word 0. Whole words are written, and bits past A are written
as zero. After the block the word that is not yet full is read once more into
the carry register.

CRC24A is computed again over every payload word as it is written, and over
the last word even when it holds only CRC24A bits and is not written. The
step is registered one cycle behind the merge read, and the report waits for
it. For a single block the decoder's CRC24A remains the reported ``crc_ok``
and the recheck guards the staging, as before. For a segmented burst the
recheck is the CRC24A of the whole payload and is part of ``crc_ok``.

The block results are gathered over the slot and reported on the slot end as
below. A slot counts as decoded in full only if its slot end has reason
NONE, every block from 0 to ``cb_last`` was decoded and written, and no block
was handed over undecoded. Otherwise ``syndrome_ok``, ``crc_ok``,
``iterations`` and ``cb_failed`` are 0.

================= ===========================================================
Report field      Value on the slot end
================= ===========================================================
``syndrome_ok``   every block passed its syndrome
``crc_ok``        every block passed its own CRC, and for C > 1 the recheck
                  of CRC24A passed
``payload_good``  ``syndrome_ok`` and ``crc_ok``, the recheck passed and
                  ``llr_zero`` is clear
``iterations``    largest count of any block
``cb_failed``     decoded blocks that failed their syndrome or CRC
``cb_last``       ``cb_last`` of the slot-end context
``ecc_*``         OR of the slot-end context and of every block item
================= ===========================================================

Once a block item arrives undecoded, the later blocks of the slot are taken
and discarded, so a flushed or dropped burst leaves exactly the blocks before
it in the slot, with the last partial word written on the slot end. A burst
whose first block is not decoded writes no payload.

3.12 Common blocks
------------------

The common blocks are listed below.

========================== =====================================================
Block                      Function
========================== =====================================================
pbd_secded_enc, _dec       Hamming code plus overall parity. All-zero data
                           encodes to an all-zero code word.
pbd_ecc_ram_1r1w, _sp      SECDED wrapper with clear after reset, correction,
                           flags and scrub. Read latency two cycles, the second
                           for the check, or three with ``READ_STAGE`` set,
                           which registers the array output before the check,
                           or one with ``OUT_STAGE`` cleared, which leaves the
                           checked word unregistered for the reader.
                           An uncorrectable word reads as zero. The scrub queue
                           holds up to 15 ticks.
pbd_ram_1r1w, pbd_ram_sp   Arrays with a read latency of one cycle. In
                           synthesis an array above 4,096 bits is built from
                           SG13G2 SRAM macros (section 4), and a smaller one
                           from flip-flops. In simulation both are behavioural,
                           and a read of the address written in the same cycle
                           returns the old word.
pbd_fifo                   Flip-flop FIFO with first-word fall-through. Full
                           throughput needs a depth of two or more. With
                           ``REG_OUT`` set, the head word comes from a
                           register loaded with the next head, and the
                           output ready only selects between two words
                           formed ahead of it. The ports behave the same in
                           every cycle. pbd_track_input sets it.
pbd_slice                  Two-entry queue whose output and input ready are
                           registers. It passes one word per cycle with one
                           cycle of latency.
pbd_skid                   Two-entry register slice at full throughput, with
                           ready, valid and data each from a flop and one
                           cycle of latency. An optional mark input flags
                           every word held or taken in while it is high.
pbd_cordic_rot, _vec       Pipelined rotation and vectoring, 14 iterations,
                           latency of the iteration count plus two. Angles
                           have pi as 2^15, and the CORDIC gain is removed
                           from the rotated vector and the magnitude. For an
                           input ``v`` the angle is within 8 LSB plus
                           ``2/|v|`` radians and the magnitude within 2 LSB.
pbd_cordic_iter            Rotation or vectoring with the results of
                           pbd_cordic_rot and _vec, one iteration per cycle
                           and one multiplier for the gain. An item takes 19
                           cycles to rotate and 18 to vector.
pbd_rst_sync               Asynchronous assert, synchronous release.
========================== =====================================================

4 Memories
==========

Every RAM is a SECDED wrapper around a plain array, with at most 64 data bits
per code word. The slot queue, FIFOs, look-ahead queues, delay lines and
payload staging are flip-flops without ECC.

The RAMs are listed below.

================== ============== ================================== ==========
Memory             Unit           Organization                       Ports
================== ============== ================================== ==========
Sample buffer      pbd_ingest     two banks of 8,192 words of 24     single
                                  sample bits and a gap flag         port each
LLR buffer 0, 1    pbd_llr_store  52 rows of 128 lanes of 8 bits,    1R1W
                                  16 code words per row
Check signs        pbd_ldpc       197 edges of 128 bits              1R1W
Check records      pbd_ldpc       42 layers of 128 lanes of 16 bits  1R1W
Shift table        pbd_ldpc       197 edges                          1R1W
Q buffer           pbd_ldpc       32 entries of 128 Q values and     1R1W
                                  hard decisions
================== ============== ================================== ==========

In synthesis (``SYNTHESIS`` defined) pbd_ram_sp and pbd_ram_1r1w build every
array above 4,096 bits from IHP SG13G2 SRAM macros, instantiated by name. A
single-port array uses 1P macros and a one-read one-write array uses 2P
macros, with port A writing and port B reading. The wrapper picks, among the
macro sizes it knows, the one that gives the least total area, tiles it in
width and depth, and decodes the upper address bits to a bank. Rows past the
last full bank are kept in flip-flops when they take less area than another
bank of macros (60 um2 per bit is assumed for a flip-flop and its write mux).
Bit masks are tied to all ones, the BIST ports are tied off and ``DLY`` is
tied high, as the macro data sheets require. In simulation the same wrappers
are behavioural arrays with the macros' read latency of one cycle.

The mapping of the RAMs is given below. Code words include the SECDED check
bits.

================== =============== ================================ ===== ============
Memory             Array (words x  Macros                           Count Area (um2)
                   bits)
================== =============== ================================ ===== ============
Sample buffer      2 x 8,192 x 31  RM_IHPSG13_1P_8192x32_c4             2    1,879,830
LLR buffer 0, 1    2 x 52 x 1,152  RM_IHPSG13_2P_64x32_c2, rows 52     72    3,788,703
                                   to 63 unused
Check signs        197 x 144       RM_IHPSG13_2P_256x32_c2_bm_bist      5      481,333
Check records      42 x 2,304      RM_IHPSG13_2P_64x32_c2              72    3,788,703
Shift table        197 x 21        RM_IHPSG13_2P_256x32_c2_bm_bist      1       96,267
Q buffer           32 x 1,296      RM_IHPSG13_2P_64x32_c2              41    2,157,456
Total                                                                 193   12,192,293
================== =============== ================================ ===== ============

No row of any RAM is kept in flip-flops. An LLR buffer of 52 rows fills 52 of
the 64 words of one bank of 36 macros.

The slow-corner clock-to-output of the 8,192-word macro is 9.43 ns of the
10.417 ns cycle, so the sample buffer sets ``READ_STAGE`` and registers the
macro output before the SECDED check. Its read latency is three cycles, and
the extra cycle stays inside pbd_ingest. The 2P macros have a clock-to-output
of about 5.3 ns, which leaves the check in the same cycle, so the LLR buffers
and the decoder memories keep a read latency of two cycles. In the LLR
buffers the second cycle ends in the response registers of pbd_llr_store.

The 2P macros do not resolve a read and a write of the same row in one cycle.
The behavioural array returns the old word in that case, so a design that
relied on it would pass in simulation. No assertion checks for it, because
the ECC scrub read may meet a write on purpose and then discards its data.

5 Cycle budgets
===============

At 8 Msym/s a symbol is 12 cycles. Stages are pipelined across slots, so
each stage has one slot time for its share, and the decoder may run one slot
behind rate recovery. The budgets below keep back-to-back 1,000-symbol bursts
at 20 iterations free of drops. The table gives each stage's budget, the
figure measured on the RTL and the make target that measured it.

============== ========================== =============================== =========================
Stage          Budget                     Measured                        Make target
============== ========================== =============================== =========================
pbd_plan       one descriptor checked     at most 143 cycles per          ``make run-plan_unit``
               within 768 cycles          descriptor, over one to nine
                                          blocks
pbd_ingest     one sample per cycle peak  reads 4,032 raw samples in      ``make run-ingest_random``
               for writes                 4,039 cycles, writes not
                                          measured
pbd_mf         one output per 2 cycles,   2,000 outputs in 3,998 cycles   ``make run-mf_random``
               first output within 64     from the first to the last,
               cycles of the first raw    first output 42 cycles after
               beat                       the first raw beat
pbd_detect     search within 2,000 cycles at most 1,055 cycles after the  ``make run-detect_unit``
               of the window read         last window sample
pbd_estim      estimation within 1,500    at most 1,186 cycles after the  ``make run-estim_unit``
               cycles of the postamble,   preamble read (P = 128), 3,994
               then one symbol per 4      to 4,000 cycles per 1,000
               cycles                     symbols
                                          4.000 cycles per symbol at the  ``make run-estim_interp``
                                          full sample rate
pbd_track      one symbol per 4 cycles    3.92 cycles per symbol, pilots  ``make run-track_rate``,
                                          off, 3.93 with pilots, on       ``make run-track_rate_pilots``
                                          4,096-symbol bursts
                                          at most 3.99 per stream and     ``make run-track_pilots``
                                          3.76 over the run, 64
                                          back-to-back bursts of 66 to
                                          231 symbols, pilots on
pbd_demap      one symbol per 4 cycles    4.000 cycles per symbol from    ``make run-demap_llr``
                                          the first to the last LLR beat
                                          of each of 32 slots
pbd_rrec       one symbol per 4 cycles    1.000 cycles per symbol in      ``make run-rrec_rate``
               (Zc of 8 or more)          data, 1.082 from context to
                                          slot-end push
pbd_ldpc       a job of full base graph 2 at most 9,454 cycles from       ``make run-ldpc_budget``
               at 20 iterations within    job to job at Zc = 72 and 128,
               10,400 cycles from job to  handoff 0 cycles, 450 per
               job, at most 500 per       iteration of full base graph 2
               iteration of full base
               graph 2
pbd_out        report and payload within  111 cycles for a single block   ``make run-out_unit``
               300 cycles                 of 44 words, 408 for a burst of
                                          nine blocks, without
                                          backpressure
                                          at most 149 cycles per slot for ``make run-top_out_budget``
                                          36 payload words, 87 for 19,
                                          with and without backpressure,
                                          single blocks
============== ========================== =============================== =========================

The pbd_plan budget is the shortest slot (64 symbols at 8 Msym/s), so that
back-to-back bursts of any length are checked as fast as they arrive. The
plan test counts a check from the start of the descriptor's checks to its
context write, less the superframe handshake, and fails above 768 cycles.
The decoder test measures a job from its acceptance to the acceptance of the
next job, where that one was waiting when the buffer was released, on
back-to-back blocks of two-block bursts, and fails if either decoder budget
is exceeded. The handoff is the time from the release to the next
acceptance, which can fall in the cycle of the release. The pbd_out unit test measures a slot from its first item to its
report event with the memory model always ready, and fails above 300 cycles
for a single block. The three pbd_track rate tests fail if any stream takes
more than 4 cycles per symbol. A stream is counted from the last output beat
of the stream before it, or from the first input beat, to its own last output
beat. pbd_rrec takes a beat per cycle, under half of its budget, because it
was not part of the front-end rework that sized pbd_mf, pbd_detect,
pbd_estim, pbd_track and pbd_demap to their budgets. The pbd_out figure is
taken at the top level on slots that wait for pbd_out, less the cycles in
which the memory model holds the write channels, and the test fails above
300 cycles. It was 95 cycles for 36 words before pbd_out took the decoder
output block by block.

6 Timing and word widths
========================

The target is 96 MHz on IHP SG13G2 at the slow corner. Every multiply and
every add wider than 16 bits has its own stage, and the SECDED check of a RAM
output has its own stage.

``make synth`` reads the whole instance with ``SYNTHESIS`` defined, so the RAM
wrappers instantiate the SRAM macros of section 4, and maps it with Yosys to
the slow-corner Liberty views (1.08 V, 125 C) of the standard cells and the
macros. Mapping runs module by module with the hierarchy kept, and the mapped
netlist is flattened. OpenROAD then builds buffer trees on the nets past the
Liberty slew, capacitance and fanout limits with ``repair_design
-pre_placement``, and times the netlist with a 10.417 ns clock and input and
output delays of section 7.2, without wire parasitics. Reset recovery
and removal are left to the layout flow, which places the reset tree.
``make synth TOP=<unit>`` does the same for one unit.

Without placement, plain ``repair_design`` resizes the driver of an
overloaded net but inserts no buffer. The first whole-instance run used it, so
the reset net and the nets into the address and enable pins of the
check-record macros stayed unbuffered there and failed by -227.04 ns,
-12.55 ns and -2.94 ns. The pre-placement mode buffers every such net. Its
buffers add delay elsewhere too, so pbd_out, for example, has +2.03 ns with it
and +2.66 ns with the plain command.

Reset reached data logic in one place. The decoder job queue of pbd_llr_store
was written in a block with asynchronous reset, but only its buffer-valid
flags were reset, so Yosys gated the enables of its other bits with
``rst_ni``. The whole queue is now reset. No other register of the instance
takes ``rst_ni`` outside its reset pin.

The whole instance has 608,783 standard cells (95,642 of them flip-flops)
with 10,720,172 um2 of standard-cell area before buffering, and the 202 SRAM
macros of section 4 with 12,665,881 um2 (``make synth`` on the RTL of commit
``c8a1b74``). The run took 35.7 minutes on a shared machine, of which Yosys
took 28 minutes, with a peak of 4.2 GB. ``repair_design -pre_placement``
inserted 77,240 buffers on 75,500 nets and left no slew, capacitance or
fanout violation. Setup is met at the slow corner with a worst slack of
+0.70 ns. Before the front-end rework the instance had 805,756 cells and
13,362,085 um2. The worst paths, one per pair of start and end register
groups, are listed below, and the worst path into a macro input has
+2.24 ns.

============================================== ========== ====================
Path                                           Slack      Unit
============================================== ========== ====================
sample buffer macro to SECDED check register   +0.70 ns   pbd_ingest
estimator state to the first loop product      +1.24 ns   pbd_track
estimator state to the second loop product     +1.33 ns   pbd_track
LLR buffer macro to its read data              +1.73 ns   pbd_llr_store
noise scale to the scaled LLR product          +1.96 ns   pbd_demap
check-sign macro to its read data              +1.97 ns   pbd_ldpc
check-record macro to its read data            +2.02 ns   pbd_ldpc
Q buffer macro to its read data                +2.02 ns   pbd_ldpc
filter read pointer to the scrub pending flag  +2.15 ns   pbd_mf to pbd_ingest
filter read pointer to the scrub read address  +2.22 ns   pbd_mf to pbd_ingest
============================================== ========== ====================

The worst hold slack is -0.52 ns with an ideal clock. Hold is repaired by
the layout flow after clock tree synthesis, so this figure is not a sign-off
result. FIFOs keep their words in a packed register array, because the
two-entry record FIFO of pbd_ldpc_update holds 4,608 bits since the check
messages were widened to 7 bits, which the layout flow would refuse as an
inferred memory above 4,096 bits.

The earlier failures were fixed in the RTL as follows. The W channel of
pbd_out is driven from the two-beat queue of ``pbd_out_writer`` instead of
through the staging multiplexer. ``pbd_estim_interp`` registers the saturated
Farrow output and the negated phase before the CORDIC. The address and enable
nets of the check-record macros are left to buffering, which times them with
more than +3 ns. They are driven through the read and write multiplexers of
the SECDED wrapper and not from one register, and a register per macro group
would add a cycle of read latency to the decoder pipeline.

The units synthesized alone are listed below, each by ``make synth
TOP=<unit>`` with pre-placement buffering on the current RTL. Multipliers are
the signal multipliers that Yosys maps to Booth arrays. Budget and measured
cycles repeat section 5, with the make target that measured them, and a unit
without a budget of its own has none listed.

============= ======= ====== ===== ========= ======== ====== ========================= ============================= ===========================
Unit          Cells   Flops  Mult. Area      Setup    Macros Budget                    Measured                      Cycles measured by
                                   (um2)     slack
============= ======= ====== ===== ========= ======== ====== ========================= ============================= ===========================
pbd_ingest     14,843  2,243     0   237,006 +0.70 ns      2 one sample per cycle      4,032 samples in 4,039 cycles ``make run-ingest_random``
pbd_plan       40,709  6,204     5   669,918 +1.34 ns      0 768 cycles per descriptor at most 131 cycles            ``make run-plan_unit``
pbd_ctrl       12,592  2,707     0   255,094 +2.51 ns      0 none                      none                          none
pbd_mf         31,087  3,872    17   500,790 +0.89 ns      0 2 cycles per output       2.000 cycles per output       ``make run-mf_random``
pbd_detect     51,747  9,266     7   887,877 +1.08 ns      0 2,000 cycles              at most 1,055 cycles          ``make run-detect_unit``
pbd_estim      76,324  9,125     8 1,143,672 +1.85 ns      0 1,500 cycles, then 4      at most 1,186 cycles, then at ``make run-estim_unit``
                                                             cycles per symbol         most 4.00 per symbol
pbd_track      39,678  6,125     9   662,104 +1.44 ns      0 4 cycles per symbol       3.92 cycles per symbol        ``make run-track_rate``
pbd_demap      21,302  2,675     4   324,188 +2.41 ns      0 4 cycles per symbol       4.000 cycles per symbol       ``make run-demap_llr``
pbd_rrec       57,152 10,562     0   943,721 +2.84 ns      0 4 cycles per symbol       1.000 cycles per symbol       ``make run-rrec_rate``
pbd_llr_store  45,556  6,463     0   815,020 +1.67 ns     72 none                      none                          none
pbd_ldpc      219,013 29,950     0 3,847,061 +1.97 ns    128 10,400 cycles from job to at most 9,454 cycles          ``make run-ldpc_budget``
                                                             job, 20 iterations
pbd_out        21,568  4,221     0   424,310 +1.78 ns      0 300 cycles                111 cycles for one block      ``make run-out_unit``
============= ======= ====== ===== ========= ======== ====== ========================= ============================= ===========================

The figures of pbd_ingest, pbd_plan, pbd_detect, pbd_demap, pbd_llr_store,
pbd_out and pbd_ldpc were taken with every output bound to settle by 30% of
the period (section 7.2), and those of the other units with the earlier
output bound of 70%.

The cell, flip-flop, area and slack figures of pbd_estim in the table were
taken before its stream sequencer was added. On the current RTL, which adds
the on-time pass with its store, the block sums of the postamble gate and
the registered outputs, ``make synth TOP=pbd_estim`` gives 133,790 cells,
13,537 flip-flops, 1,902,558 um2 of standard cells and one SRAM macro, and
meets setup with +2.255 ns.

The LLR buffers had 68 rows, one per column of base graph 1, until they were
cut to the 52 rows of section 3.9. No 2P macro lies between 64 and 256 words,
so rows 64 to 67 of each buffer were kept in flip-flops, 4,608 per buffer
with a registered read of 1,152 more. The table below compares pbd_llr_store
at 68 rows (commit ``9da56e4``) with 52 rows, both with the response
registers inside the buffers and timed with the earlier output bound of 30%
of the period.

========================== ================== ================== ===================================
Figure                     68 rows            52 rows            Make target
========================== ================== ================== ===================================
Cells                      72,479             42,675             ``make synth TOP=pbd_llr_store``
Flip-flops                 17,577             6,049              ``make synth TOP=pbd_llr_store``
Standard-cell area (um2)   1,700,947          782,094            ``make synth TOP=pbd_llr_store``
SRAM macros                72, 3,788,704 um2  72, 3,788,704 um2  ``make synth TOP=pbd_llr_store``
Worst setup slack          +1.73 ns           +2.02 ns           ``make synth TOP=pbd_llr_store``
========================== ================== ================== ===================================

The 11,528 flip-flops removed are the 9,216 tail-row bits, the 2,304 bits of
the two tail read registers and a few select bits. Both runs meet setup at
96 MHz on the slow corner, with the worst path from a macro read through the
SECDED check. The macro count is unchanged, because 52 and 68 rows both take
one bank of 64-word macros per buffer.

pbd_ldpc was synthesized again with the hard-decision snapshot of
``pbd_ldpc_stop``, and before it had 201,966 cells, 26,370 flip-flops and
3,508,897 um2 with the same slack. Its worst path is unchanged, from a
check-sign macro to its read data.
pbd_out was synthesized again with the merge stage for multi-block bursts,
and before it had 14,006 cells, 4,031 flip-flops and 347,185 um2 with +2.37
ns. Most of the growth is the two 64-bit word selections and the 128-bit
shift of ``pbd_out_stage``. Its worst path runs from ``b_valid_i`` to a
statistics counter, and the merge path to the W queue has +4.14 ns.

The front-end units were rebuilt to run at their budgets. Before the rework,
by the same command, pbd_mf had 54,285 cells and 848,782 um2 with 34
multipliers, pbd_detect 102,599 cells and 1,473,883 um2 with 8, pbd_estim
134,989 cells and 1,970,832 um2 with 42, pbd_track 70,559 cells and
1,119,157 um2 with 27, and pbd_demap 54,494 cells and 777,782 um2 with 22.
Together they fell from 6,190,436 to 3,396,465 um2, by 45%.

The worst path of pbd_ingest runs from the sample buffer macro to the register
in front of the SECDED check. The worst path of pbd_llr_store runs from an LLR
buffer macro through the SECDED check into the scrub state of the buffer
(+1.67 ns), and the paths through the buffer selection into the response
registers have +1.80 ns. The worst path of pbd_estim runs from
the ``drop_i`` input to the read cancel, and its worst internal path has
+2.57 ns. The worst path of pbd_mf runs from the sample counter input through
a 48-bit subtract into the output queue.

The word widths as built are given below.

======================= ===================================
Quantity                Width
======================= ===================================
Input sample            12 bits per component
Filtered sample         14 bits per component
Symbol to pbd_track     16 bits per component
Channel LLR             6 bits
APP value               8 bits
Check message           sign and 5-bit magnitude
Normalization factor    0.75
======================= ===================================

7 Layout
========

``make pnr`` lays out the instance unit by unit with the OpenROAD flow on
IHP SG13G2, each unit in its own work folder and at full size except
pbd_ldpc (section 7.7), from one flow
setting (``syn/config.mk``) and one constraint file (``syn/pbd.sdc``). The
clock is 10.417 ns at a slow (1.08 V, 125 C) and a fast (1.32 V, -40 C)
corner. ``syn/pnr_check.sh`` passes a unit only when every net is routed,
the detailed router leaves no DRC violation, setup and hold slack are not
negative at either corner, every port but the clock has a minimum and a
maximum delay in the final constraints, and the clock reaches no register
or SRAM macro earlier than the port bounds assume (section 7.2).

7.1 Floorplan and pins
----------------------

A unit laid out alone has every bit of its interface as a pin on the die
edge. The pins are placed by the flow on Metal2 (top and bottom edges,
0.42 um track pitch) and Metal3 (left and right edges, 0.48 um), at least
two tracks apart. The die is square with a 20 um margin for the power ring.
``syn/floorplan.tcl`` sizes it for 40% utilization of the cells that the
floorplan step keeps, unless the pins need more edge. It then grows the die
until the pins take at most one track in four along the edge, so that every
pin keeps room to leave the edge on its own layer. pbd_ingest keeps its
fixed 1,900 um die, which holds its two sample-buffer banks, and pbd_rrec a
fixed 1,740 um die with its four cursors in the corners (section 7.9).

The part pbd_llr_buffer has a fixed die of 2,550 by 2,228 um as well. The
flow's macro placer found no arrangement for its 36 macros (703 by 75 um,
with every pin on one long edge) on the die of 40% utilization, so
``syn/llr_buffer_macros.tcl`` places them in three columns of back-to-back
pairs. Each channel between two pairs is 175 um high and faces the pins of
six macros, and the channels at the bottom and top face three. No signal
layer crosses a macro vertically, and the global router puts almost no wire
over a macro in either direction, so the channels and the strips between
the columns carry every net. The macros therefore take the channels in the
order of their RAM column index, and only four of the sixteen 72-bit words
have bits in a second channel. The pins are kept off the top and bottom
edges, which reach only the end channels. On the two side edges the 2,101
pins need 2,017 um each for one pin in four Metal3 tracks, which the die
height gives.

pbd_detect has a fixed die of 2,589 um. Its eleven lane macros (443 um
square, with pins on all four faces) stand in one ring, three on the west,
north and east sides and two on the south side, 80 um in from the core
edge (``syn/detect_macros.tcl``). The sides turn like a pinwheel, so that
each side owns the corner at its start and the lanes of one side are
spread evenly over the rest, with gaps of 173 um (380 um on the south
side). The centre of about 1.5 mm is left to the logic that feeds and reads
every lane, and the band behind each lane is closed to cells.
``syn/detect_pins.tcl`` runs before the pins are placed and closes the die
edge behind each lane, 20 um beyond it on either side, to the ports.

The floorplan step removes the synthesis buffers and gives every tie load a
tie cell of its own after the die is set. ``syn/floorplan.tcl`` therefore
counts the synthesized area less every buffer, plus one tie cell per tie
load. The die used to be sized from the synthesized area, which left the
layouts of section 7.4 well below 40% once the buffers were gone. The
flow's synthesis and floorplan steps alone (``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/config.mk DESIGN_NAME=pbd_plan floorplan`` with
``NUM_CORES=2``) give the figures below for pbd_plan. The earlier die is
computed from the same synthesized netlist by the earlier rule, and its
utilization from the area the floorplan step reports after buffer removal.

================================== ============== ==============
Figure                             Earlier rule   Kept cells
================================== ============== ==============
Synthesized area                   964,657 um2    964,657 um2
Area counted for the die           964,657 um2    658,391 um2
Area after buffer removal          658,333 um2    658,333 um2
Die side                           1,593 um       1,323 um
Utilization after buffer removal   27%            40%
================================== ============== ==============

The layouts of section 7.4 keep counting, because ``syn/pnr_check.sh``
and ``syn/pbd.sdc`` are unchanged and the die size is not among the checks.
No layout has been run on the smaller dies yet, so their routing and run
time are not known. On the part pbd_detect_lane the same steps counted
63,145 um2 for the die, and the floorplan step reported exactly that area,
40% utilization, after its buffer removal.

The port counts and the die side of each unit are listed below. Cell area is
the synthesized area, macros included. The rows of pbd_ctrl, pbd_out and
pbd_plan come from the floorplan step of ``make pnr`` on the RTL of commit
``c8a1b74``, and that of pbd_ingest from an earlier run.

=========== ====== ============ ============= ============= ===========
Unit        Pins   Cell area    Side for 40%  Side for the  Die side
                   (um2)        utilization   pins
=========== ====== ============ ============= ============= ===========
pbd_ctrl     2,448      270,728        863 um      1,102 um    1,102 um
pbd_out      2,497      358,406        987 um      1,124 um    1,124 um
pbd_plan     2,237      920,714      1,557 um      1,007 um    1,557 um
pbd_ingest   2,048    2,127,136        fixed         922 um    1,900 um
=========== ====== ============ ============= ============= ===========

pbd_ctrl exports both shadow banks and the static configuration (1,924
output bits), and pbd_out takes 2,025 input bits. In an earlier run, on the
die sized for 40% utilization, the pins of pbd_ctrl took 2,438 of its 3,832
pin slots (64%), against 50% of 4,890 on the die sized by the pins.

7.2 Port constraints
--------------------

Every input of a unit is timed as settling 30% of the period (3.125 ns) after
the ideal clock edge, and every output must settle by the same time, so its
maximum output delay is the other 70% of the period. A path between two units
therefore fits in one period, and a unit has no path from an input port to an
output port. Every output is driven by a flop of its unit, through buffers
only, except ``fs_o`` of pbd_mf, which leaves through the read multiplexer of
its output queue. The 3.125 ns cover the clock insertion delay of the unit,
the clock-to-output time of the flop and the wire to the die edge. ``syn/pnr_check.sh`` fails a unit whose
final constraints let an output settle later than an input is assumed to.

A part of a unit (section 7.4) meets only the logic of its unit, and the
layout of the unit times every path through the part with the part's timing
model. Where the defaults do not fit, a part takes per-port bounds from
``syn/ports/<part>.tcl``, which give each input the time at which the unit
settles it and each output the time that the unit's logic needs after it.
Every stage of the flow reads a copy of ``syn/pbd.sdc`` in its results
folder, so ``syn/config.mk`` names the part's file in ``PBD_PORT_FILE``.

The flops
on the far side of a port are on the same clock tree as the unit, so they
launch and capture one insertion delay after the ideal clock edge. The
minimum bounds include that delay. Without it, hold repair would pad every
port path by the whole insertion delay. One constraint file serves both corners, so
both minimum bounds take the fast corner, where the far flop launches
earliest. The input minimum is the earliest fast-corner insertion (0.5 ns)
plus the shortest fast-corner clock-to-output time of a flop (0.09 ns). At
the slow corner this bound is about 0.7 ns earlier than the far flop can
launch, which adds hold margin there and never removes it.

Every port of a unit meets a port of another unit or of the instance, and
the instance is not laid out whole, so no run times the nets between units.
The two minimum bounds therefore describe one time. An input is timed as
changing no earlier than 0.59 ns after the ideal edge, and an output must
not change before it, which gives the output a minimum delay of -0.59 ns.
The port delays are given below, relative to the ideal edge of ``clk_i``.

========= =========== ===========
Port      Minimum     Maximum
========= =========== ===========
Input     +0.59 ns    3.125 ns
Output    -0.59 ns    7.292 ns
========= =========== ===========

The input minimum also applies to ``rst_ni``, whose removal check is timed
like any input.

Both minimum bounds rest on the far flop being clocked no earlier than the
insertion delay they assume (``insertion_fast`` in ``syn/pbd.sdc``). The
clock tree of a unit alone is shorter than that. In the layout of pbd_ctrl
of commit ``f66d06e`` the tree reached its flops 0.26 to 0.38 ns after the
edge at the fast corner. ``syn/grt_clock_delay.tcl`` therefore puts delay
cells (``sg13g2_dlygate4sd1_1`` to ``sg13g2_dlygate4sd3_1``) between the
clock port and the root of the built tree, before global routing. It adds
one cell at a time and times the clock again, until the earliest
fast-corner arrival at a register or SRAM macro reaches ``insertion_fast``.
The cells delay every sink alike, so the skew is unchanged, and they are
marked do-not-touch. A unit with SRAM macros gets one tree for the macros
and one for the registers, so its port first gets a ``sg13g2_buf_16`` that
drives both roots, and the delay cells go ahead of it. The arrival is timed with ideal wires at that point,
because the routed wires can only make it later. The parasitic estimates of
placement and global routing cannot be used, since they put the earliest
arrival of pbd_ctrl at 0.52 ns against 0.26 ns with extracted parasitics.
The repair after global routing then times the unit with the new arrivals.
The cells delay the outputs at the slow corner by about twice their
fast-corner delay, which the output setup slack of each unit then carries.

``syn/pnr_check.sh`` therefore runs ``syn/pnr_clock.tcl`` through the flow
on the final database of each unit, with its final constraints and
extracted parasitics. The script reads the rising-edge clock latency at the
fast corner from OpenSTA (``report_clock_latency``) over the clock pins of
the registers and SRAM macros. A part read as a macro adds the clock tree
delay of its timing model. Only the fast libraries are read in this step,
because with both corners loaded OpenSTA takes pin capacitances and the
clock tree delay of a part from the slow libraries, which are read first. The unit fails when the earliest arrival is
below ``insertion_fast``, and also when the figure cannot be read. The
latest arrival is printed for information. The skew between the clock trees
of two units is not timed either.

7.3 Timing repair
-----------------

Placement is timing driven, because every unit laid out with wire-length
driven placement missed setup after global routing (by 0.16 ns in pbd_ctrl
up to 2.50 ns in pbd_ingest). Timing is repaired after placement, after
clock tree synthesis and again after global routing on the routed
parasitics. Every OpenROAD step, the detailed router included, runs on
``NUM_CORES`` threads (4 by default). ``make -j2 pnr`` runs two flows side
by side, each flow's own steps in turn, because the flow's Makefile is not
safe to run in parallel.

Global routing reduces the capacity of every routing layer by 50%, the
flow's default, in place of the 5% of the platform's own global-route
script. With 5% the global router packed Metal2 and Metal3 and the detailed
router shorted there (section 7.5). A run of pbd_ctrl with 50% reached zero
violations in six iterations, against eight, with about three times the
wire on Metal4 and Metal5.

Hold is repaired with a margin of 0.2 ns after CTS and after global
routing, and not after detailed routing. The routed parasitics took 0.21 ns
off the fast-corner hold slack of a pbd_ctrl output, which then failed by
4 ps. A margin of 0.4 ns on every path made CTS pad over 3,000 register
paths and stop at the flow's buffer limit, so output ports alone get an
extra 0.3 ns. ``syn/grt_hold_pre.tcl`` reads ``syn/pbd.sdc`` again with
that margin before the global-route step, and ``syn/grt_hold_post.tcl``
reads it without the margin before the step writes its constraints, so
every later step and the sign-off reports use the real port bounds. The
inputs of the SRAM macros get 0.3 ns more in the same way (section 7.8).

7.4 Results
-----------

The units below were laid out with the composing port bounds of section
7.2, each in a flow of its own under ``taskset -c 3-7`` as soon as its RTL
was final, beside other flows and builds. ``syn/pnr_check.sh`` read the
final results, and the figures come from the final stage, which times the
routed layout with extracted parasitics. Cells exclude fill and antenna
diodes.

============================ ============== ============== ============== ============== ==============
Figure                       pbd_ctrl       pbd_mf         pbd_out        pbd_plan       pbd_ingest
============================ ============== ============== ============== ============== ==============
Commit                       ``c64e05c``    ``c64e05c``    ``ea829e2``    ``c617168``    ``4431c45``
Cells                        16,191         49,151         33,844         44,066         20,080
Standard-cell area           300,788 um2    693,524 um2    555,482 um2    770,529 um2    2,180,717 um2
Die                          1,216,609 um2  1,671,849 um2  1,283,689 um2  1,758,276 um2  3,610,000 um2
Setup slack, slow corner     +0.520 ns      +0.011 ns      +0.520 ns      +0.483 ns      -0.290 ns
Hold slack, slow corner      +0.390 ns      +0.320 ns      +0.357 ns      +0.446 ns      +0.247 ns
Setup slack, fast corner     +2.024 ns      +1.803 ns      +2.071 ns      +1.997 ns      +1.844 ns
Hold slack, fast corner      +0.191 ns      +0.192 ns      +0.160 ns      +0.177 ns      +0.163 ns
Clock arrival, fast corner   0.607-0.691 ns 0.616-0.727 ns 0.634-0.823 ns 0.673-0.804 ns 0.765-1.083 ns
Unrouted nets                0              0              0              0              0
Router DRC violations        0              0              0              0              0
Flow wall time               56 minutes     125 minutes    146 minutes    151 minutes    84 minutes
Check                        passed         passed         passed         passed         failed
============================ ============== ============== ============== ============== ==============

The gate test of ``make gate`` (``dv/gate/gate.sh``) passed on the routed
netlists of pbd_ctrl, pbd_mf, pbd_out and pbd_plan in 32, 150, 46 and 68
cycles. pbd_ingest misses setup on a path from ``rd_req_i`` on which the
hold repair placed delay cells (Known Issues). The README (Layout) lists
every unit and part laid out since, with the same figures.

The gate testbenches of pbd_rrec, pbd_llr_store and pbd_ldpc were
run on the netlists of ``make synth TOP=<unit>`` from the RTL of commit
``6b6bcd9``, through ``dv/gate/gate.sh`` with the netlist named. They reach
the netlist only through the unit ports, so they need no change for the
routed netlist, on which they have not run yet. All three passed (section 6.2
of the Pawcatuck-BDM Verification Plan). The synthesis runs are listed below.
They were limited to four cores and ran beside two layout flows, at a load
average of about 15 on eight cores. The setup slack is that of the timing
step of ``make synth`` at the slow corner, before placement.

============== ======== =========== ======= ========== ====== ===========
Unit           Yosys    make synth  Cells   Flip-flops Macros Setup slack
============== ======== =========== ======= ========== ====== ===========
pbd_rrec       239 s    349 s       54,985  10,600     0      +2.231 ns
pbd_llr_store  272 s    371 s       42,663  6,049      72     +2.017 ns
pbd_ldpc       1,215 s  1,663 s     201,162 26,308     128    +1.974 ns
============== ======== =========== ======= ========== ====== ===========

The gate test of pbd_rrec took 228 cycles, that of pbd_llr_store 91 and that
of pbd_ldpc 665, of which 205 are its RAM clears.

The cells that the flow would lay out were counted after its floorplan
step, which removes the synthesis buffers, by running the flow's synthesis
and floorplan alone on each unit (``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/config.mk DESIGN_NAME=<unit> floorplan`` with
``NUM_CORES=1``) on the RTL of commit ``6b6bcd9``. pbd_plan has 34,253
cells, pbd_mf 43,494, pbd_track 46,956, pbd_llr_store 50,877 besides its 72
SRAM macros, pbd_rrec 62,124, pbd_detect 71,151 and pbd_estim 84,824. Up to
13% of them are tie cells, and in pbd_mf and pbd_track every tie cell holds
the reset pin of a flip-flop without reset. pbd_track, pbd_rrec and
pbd_estim are set up to be laid out in parts, with the sub-modules listed in
``syn/blocks.mk`` read as macros. pbd_track_loop alone has 14,498 cells by
the same command, and its floorplan has the sub-module power grid. With
abstract views written from that floorplan and its synthesized netlist in
place of its source, pbd_track has 32,590 cells and the one macro by the
same command. pbd_ldpc was not run.

pbd_estim is laid out with six parts: ``pbd_estim_interp``,
``pbd_estim_seg``, ``pbd_estim_timing``, ``pbd_estim_uw``,
``pbd_estim_points`` and ``pbd_estim_step``. The last two make up
``pbd_estim_pass``, which is past the limit whole. pbd_estim_points holds
the 257-word store of the pass in one ``RM_IHPSG13_2P_256x32_c2_bm_bist``
macro, so it and pbd_estim are among the units that read the SRAM views
(``SRAM_UNITS`` of ``syn/config.mk``). The flow's floorplan has not been
run on the current RTL of pbd_estim, so the split was sized from the cell
counts of ``make synth TOP=<module>`` listed below, less the buffers of
synthesis. The top that remains is pbd_estim less its six parts. These
counts hold one tie cell in all, while the flow's counts above hold up to
13% tie cells, so the flow will lay out somewhat more.

================== ======= ======= ============== ===========
Module             Cells   Buffers Less buffers   Setup slack
================== ======= ======= ============== ===========
pbd_estim_interp   17,919  906     17,013         +2.477 ns
pbd_estim_seg      18,328  857     17,471         +1.462 ns
pbd_estim_timing   9,923   808     9,115          +1.883 ns
pbd_estim_uw       5,274   287     4,987          +0.835 ns
pbd_estim_points   30,537  1,435   29,102         +2.780 ns
pbd_estim_step     20,127  1,126   19,001         +1.716 ns
pbd_estim whole    128,032 7,095   120,937        +1.955 ns
Top of pbd_estim                   24,248
================== ======= ======= ============== ===========

The worst paths of pbd_estim_uw and pbd_estim_step start at their input
ports, which the port bounds of section 7.2 take as settling at 30% of the
period unless the part's own bounds say otherwise. The counts of the table
were taken before the postamble gate took its C from blocks. That change
puts the block sums (768 flip-flops) in the top of pbd_estim, adds 43
output ports to pbd_estim_points and changes the gate of pbd_estim_uw, and
the parts have not been synthesized alone since.

pbd_llr_store is also set up to be laid out in parts, with one
``pbd_llr_buffer`` (a SECDED buffer of 52 rows with its 36 SRAM macros) as
its part, laid out once and read twice. Before the split both buffers were
instances of the parameterized ``pbd_ecc_ram_1r1w``, which yosys-slang names
by instance, so they could not share a layout. The wrapper adds a level of
hierarchy and no logic. Its elaborated netlist therefore differs from the
one before in its names, and the layout of pbd_llr_store whole that was
started on the earlier RTL is compared with the new RTL by a Yosys
equivalence check of the two elaborated and flattened netlists, with the
names of the new one stripped of the wrapper level (``equiv_make``,
``equiv_struct``, ``equiv_simple``, ``equiv_induct``). All 18,658
equivalence points were proven, with the SRAM macros as black boxes matched
by name, so the running layout of pbd_llr_store whole holds the same logic
as the new RTL. ``make run-rrec_mix``, ``make run-rrec_offsets`` and ``make
run-rrec_owner`` give logs identical to those before the split, cycle
counts included. ``make formal-llr_store`` passes, and so do ``make
run-top_scrub_meet`` and ``make run-top_ecc``, which plant errors in the LLR
buffers through the new hierarchy. That layout of pbd_llr_store whole
predates the response registers of the store, so it no longer holds the
logic of the current RTL. The first layout of the part stopped in macro
placement (Pawcatuck-BDM Known Issues).

Since the checked row leaves ``pbd_llr_buffer`` unregistered, its read
outputs carry the macro read and the SECDED check (about 8.2 ns after the
clock edge in ``make synth TOP=pbd_llr_buffer``), and the store adds only
its buffer selection before the response registers. The read and write
requests reach the part through the owner check and the port multiplexers
of the store. These ports take the bounds below from
``syn/ports/pbd_llr_buffer.tcl``, and every other port of the part keeps
the bounds of section 7.2.

=============================== ========= ==========================================
Port                            Bound     Logic of pbd_llr_store on the far side
=============================== ========= ==========================================
``rd_en_i``, ``rd_row_i``,      input     owner check and port multiplexer after
``wr_en_i``, ``wr_row_i``,      3.7 ns    the unit input bound of 3.125 ns
``wr_data_i``
``rd_data_o``                   output    buffer selection and the hold multiplexer
                                1.0 ns    of the response register (0.33 ns), setup
                                          (0.20 ns) and the wire
``rd_corrected_o``,             output    buffer selection, OR over the 16 words and
``rd_uncorrectable_o``          1.4 ns    the valid gate (0.79 ns), setup (0.19 ns)
                                          and the wire
``ecc_o``                       output    event register, setup and the wire
                                1.0 ns
=============================== ========= ==========================================

The logic figures come from the paths into the response registers and from
the ports into the macro inputs in ``make synth TOP=pbd_llr_store``. With
these bounds ``make synth TOP=pbd_llr_buffer`` meets setup with +1.139 ns,
on the path from a macro through the check to ``ecc_o``.

pbd_detect is set up in the same way with one lane unit of its correlator
(``pbd_detect_lane``) as its part, laid out once and read eleven times. The
lane units hold the ring state of all 33 hypotheses and most of the adders
of the correlator. The shared complex multiplier, the squarer and the sample
stage stay in ``pbd_detect_corr``. The flow's synthesis and floorplan steps
alone give the part 4,299 cells after buffer removal (576 of them tie
cells), so the eleven units hold about 47,300 of the 71,151 cells of
pbd_detect given above, and the unit in parts is expected near
24,000 cells besides its eleven macros. The unit in parts has not been
synthesized. ``make run-detect_unit`` gives the same
log before and after the split, every slot's decision, timing, peak and
frequency and the search cycle counts included.

Every output of ``pbd_detect_lane`` is a register except the two segment
sums (``next_re_o`` and ``next_im_o``), which leave the adders of the unit
for the close selection of ``pbd_detect_corr``. That selection takes them
into the operand registers of the complex multiplier. The sign sums that
feed the adders come straight from the registers of the sample stage. These
four ports take the bounds below from ``syn/ports/pbd_detect_lane.tcl``, and
every other port of the part keeps the bounds of section 7.2.

=========================== ========= ==============================================
Port                        Bound     Logic of pbd_detect on the far side
=========================== ========= ==============================================
``sum_iq_i``, ``diff_iq_i`` input     registers of the sample stage, so clock
                            1.8 ns    insertion, clock to output and the wire
``next_re_o``,              output    AND-OR selection over the eleven units
``next_im_o``               1.4 ns    (0.60 ns) and the setup of the operand
                                      register (0.21 ns), with the rest for wires
=========================== ========= ==============================================

The selection and setup figures come from the path into the operand
register in ``make synth TOP=pbd_detect``. With these bounds ``make synth
TOP=pbd_detect_lane`` meets setup with +2.603 ns, and the sign sums reach
the segment sums 5.57 ns after the clock edge, against 9.02 ns required.

``make gate`` passes the parts of a unit in parts (``GATE_PARTS``) to
``dv/gate/gate.sh``, which compiles the routed netlist of every part that the
unit's netlist instantiates with it, and fails naming the part whose routed
netlist is missing. A netlist named on the command line, such as the
flattened one of ``make synth``, instantiates no part and needs none. Only
the failing case was run, on a stand-in netlist of pbd_rrec that
instantiates pbd_rrec_cursor without a layout of it.

7.5 Cause of the earlier failures
---------------------------------

The earlier floorplan of pbd_ctrl was run again to detailed routing with
the earlier flow setting and constraints. Its global routing has no
overflow on any layer, which points to local causes of the router
violations and not to a lack of tracks. The global usage of both floorplans is
given below.

========= ========================= =========================
Layer     Usage, 40% utilization    Usage, die sized by pins
========= ========================= =========================
Metal2    36.9%                     25.1%
Metal3    34.0%                     25.1%
Metal4    2.7%                      0.9%
Metal5    2.8%                      1.0%
========= ========================= =========================

Pin access of the standard cells takes most of the early run time. The
router analyses 1,443 to 1,467 unique cell placements before it routes, once
in global routing and again in detailed routing. The global-route step of
pbd_ctrl took 74 minutes on a loaded machine (49% of its four threads), of
which the routing itself took under a minute.

The detailed router of the current setup was restarted from the
global-route database of pbd_ctrl after its first run had been stopped. Its
summaries after the first two iterations classify the violations by type
and layer, as listed below. Nearly all are shorts and spacing violations on
Metal2, with the rest on Metal3.

=============== ====== ====== ====== ====== ====== ======
Iteration 0     Metal1 Via1   Metal2 Via2   Metal3 Metal4
=============== ====== ====== ====== ====== ====== ======
Short                0     14  9,579     12  1,346      9
Metal spacing      213      0  8,842      0    173      4
Recheck             24      0  2,316      0    502     32
Cut spacing          0      5      0      1      0      0
=============== ====== ====== ====== ====== ====== ======

After iteration 1, 12,983 violations were left (6,473 shorts and 5,951
spacing violations on Metal2, 356 shorts and 121 spacing violations on
Metal3). The routed wire lies almost entirely on the two lowest routing
layers: 635 mm on Metal2 and 579 mm on Metal3, against 44 mm on Metal4 and
23 mm on Metal5, and global routing had put only about 1% of the capacity of
Metal4 and Metal5 to use. The global router sees no overflow on Metal2 and
Metal3 at 25% use, while the detailed router cannot fit the same wires
beside the standard-cell pins there. So the cause lies in the global
router's picture of Metal2 and Metal3 capacity and not in the IO pins or the
power grid, which account for few violations. The next attempt raises the
global-route capacity adjustment of Metal2 and Metal3, so that wires move to
Metal4 and Metal5, and places with less density. The places of the
violations have not been classified.

7.6 Global-route failure of pbd_ingest
--------------------------------------

The first run of ``make pnr-pbd_ingest`` that reached its end (commit
``56b2671``, ``NUM_CORES=2`` beside a second flow) stopped in global
routing with GRT-0116. The total overflow was 12,912 (Metal2 3,966, Metal3
3,925, Metal4 3,754, Metal5 1,267) at an average usage of 17.6%. The 11,907
entries of its congestion report were classified against the failed
database, as listed below. The report gives no layer, so a horizontal entry
stands for Metal3 and Metal5 and a vertical one for Metal2 and Metal4.

================================ ========= ======== ======== ========
Place                            Direction Capacity Entries  Overflow
================================ ========= ======== ======== ========
Over an SRAM bank                H         0        4,484    4,839
Over an SRAM bank                H         1 to 6   50       67
Over an SRAM bank                V         0        7,165    7,705
Gap of 62 um between the banks   H         11 to 14 186      279
Lower edge row of bank 0         V         0        21       21
Left of the banks                H         0        1        1
Near IO pins                     any       any      0        0
Power straps outside the banks   any       any      0        0
Standard cells elsewhere         any       any      0        0
================================ ========= ======== ======== ========

The SRAM obstructions cover Metal2 to Metal4, and the router also closes
Metal5 above a macro whose highest obstructed layer is Metal4, so a bank
footprint has no track on any routing layer. Both banks stood at the left
core edge with their pins down. The 82 connected pins of bank 1 faced the
62 um gap between the banks, where placement put 1,614 cells, and 221 nets
had to leave that gap across a bank. The 40 um macro halo never applied,
because the macros are placed by script before the macro placer, which
skips fixed macros. The capacity adjustment of 0.5 is not the cause, since
the bank footprints have no capacity before any derating. Bank 0 is now
mirrored, so the pins of both banks face one band of about 542 um between
them that opens onto the free strip at the right, and no net needs to cross
a bank. Section 7.8 gives the run of this floorplan.

7.7 Reduced pbd_ldpc
--------------------

pbd_ldpc (198,547 cells in section 6) is past the size that the flow lays
out in one run, so it is laid out with 16 lanes in place of 128. The define
``PBD_LANES`` sets ``LANES`` in the package, and the largest lifting size
``ZC_MAX`` follows it. Without the define both stay at 128.
``syn/blocks.mk`` sets the define for pbd_ldpc alone, and ``syn/config.mk``
passes it to the flow's synthesis (``VERILOG_DEFINES``). Below 64 lanes the
message memories and the Q buffer of the decoder take SECDED words of one
lane count (16 bits) in place of 64 bits, so that every memory splits into
whole words. The layer schedule, the shift tables and the control logic are
as at full size. The reduced decoder supports lifting sizes up to 16 only.

The define must leave every unit at its full size unchanged, so that the
layouts already made keep counting. The elaborated netlist of each unit was
written before and after the change, with

.. code-block:: text

   yosys -p "read_liberty -lib <SRAM Liberty views>; read_slang -DSYNTHESIS
     --keep-hierarchy --top <unit> -I rtl/common <files of rtl/pbd_top.f>;
     hierarchy -top <unit>; proc; write_rtlil <unit>.il"

and the two RTLIL files compared byte for byte. They are identical for
pbd_ctrl, pbd_out, pbd_demap, pbd_plan, pbd_rrec_cursor, pbd_rrec,
pbd_llr_store and pbd_ldpc at 128 lanes, and also for pbd_ingest,
pbd_detect, pbd_mf, pbd_track and pbd_estim. The comparison was repeated
after the splits of pbd_llr_store and pbd_detect (section 7.4), with the
same result for every unit but those two, whose hierarchy changed.

``make elab ELAB_TOP=pbd_ldpc ELAB_DEFINES=-DPBD_LANES=16`` finds no latch,
loop, undriven or multiply driven net in the reduced decoder, and slang
elaborates it without a warning. The flow's synthesis and floorplan steps
were run alone on it (``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/config.mk DESIGN_NAME=pbd_ldpc floorplan`` with
``NUM_CORES=2``), with the results below.

================================== ==================
Figure                             Reduced pbd_ldpc
================================== ==================
Cells after synthesis              101,802
Flip-flops                         8,318
Cells after buffer removal         54,771
Tie cells among them               9,126
SRAM macros                        22
Synthesis wall time                1.9 minutes
================================== ==================

At 54,771 cells the reduced decoder is still above the 40,000 cells that
one flow finishes within a session, because the payload staging, the shift
tables, the ROMs and the control do not scale with the lanes. The figures
above predate the early-stop snapshot. The floorplan of the current RTL
keeps 47,987 instances with the 22 macros after it removes 58,828 buffers.
Both layouts of the reduced decoder, at 40% and 28% utilization, stopped in
global routing (Pawcatuck-BDM Known Issues).

The gate testbench of pbd_ldpc runs at the reduced size. ``make gate``
passes the defines of ``syn/blocks.mk`` to ``dv/gate/gate.sh``, which
compiles the testbench with them and hands them to the generator, so that
the LLR rows are 16 lanes wide. Both code blocks of the test use Zc = 5. On
the netlist of the flow's synthesis step above the test passed in 665
cycles. The routed netlist does not exist yet.

7.8 pbd_ingest with facing banks
--------------------------------

The floorplan with facing banks was laid out by ``make pnr-pbd_ingest`` on
commit ``896bd7e`` with two threads beside a second flow
(``make -j2 pnr NUM_CORES=2``). Global routing passed after 12 extra
iterations, and every net was routed without a router DRC violation. The
run failed the hold check at both corners, as the results below show.

============================ ===============
Figure                       pbd_ingest
============================ ===============
Cells                        18,707
SRAM macros                  2
Area, cells and macros       2,156,297 um2
Die                          3,610,000 um2
Setup slack, slow corner     +0.505 ns
Hold slack, slow corner      -0.083 ns
Setup slack, fast corner     +4.622 ns
Hold slack, fast corner      -0.011 ns
Unrouted nets                0 of 19,067
Router DRC violations        0
Flow wall time               108 minutes
============================ ===============

Global routing took 15 minutes and detailed routing 84. The detailed router
went from 7,725 violations through 2,726, 2,548, 102 and 1 to 0 in its first
round, from 158 through 18 and 26 to 0 after 12 antenna diodes, and from 2
to 0 after one more diode.

The hold violations were classified with OpenSTA on the final netlist and
parasitics. All 13 violating endpoints at the slow corner and all 4 at the
fast corner are address and data inputs of the two SRAM macros (``A_ADDR``
and ``A_DIN``), driven by registers of the scrub and port logic of each
bank. No port and no register-to-register path fails. The macros have a
hold time of 0.66 ns at the slow corner, and the clock tree reaches them
through six delay buffers, later than the launching registers. The hold
repair after global routing (margin 0.2 ns, 36 buffers) left too little
margin for the routed parasitics on these pins. The gate test of ``make
gate`` (``dv/gate/gate.sh``) passed on the routed netlist in 8,699 cycles.

The repair after global routing now gives the SRAM inputs 0.3 ns of hold
margin on top of the flow's 0.2 ns (``PBD_MACRO_HOLD_MARGIN`` in
``syn/config.mk``). ``syn/grt_hold_pre.tcl`` sets it as hold uncertainty on
the clock pins (``A_CLK``, ``B_CLK``) of every SRAM macro, which raises the
required time of each hold check at the macro's inputs and of no other
check. ``syn/grt_hold_post.tcl`` removes it before the step writes its
constraints, so the later steps and the sign-off reports check the real
hold times. The routed slack was 0.283 ns below the repaired one at the
slow corner, so 0.5 ns in all is expected to leave about 0.2 ns. A larger
margin on every path was ruled out by the CTS result of section 7.3. The
clock to the macros was not balanced with the launching registers instead,
because an earlier macro clock also launches the read data earlier, which
moves hold slack from the macro inputs to the registers that capture the
macro outputs. On the reduced pbd_ldpc floorplan of section 7.7 the
hooks raised the required time at a macro data input from 0.34 ns to
0.64 ns and brought it back, and the constraints written afterwards hold no
uncertainty. pbd_ingest has not been laid out again with this setting, and
no layout with SRAM macros has run through these hooks yet.

7.9 Floorplan and clock tree of pbd_rrec
----------------------------------------

pbd_rrec reads its four cursors (``pbd_rrec_cursor``, 634 by 634 um) as
macros. Its one run with the bounds of section 7.2 stopped in clock tree
synthesis. Three causes were found with OpenSTA on the placed database of
that run, with CTS run again on a copy and placement parasitics.

* The die, sized for 40% utilization with the macros counted, was 2,340 um
  wide, so the logic sat at 18% density. The macro placer put three cursors
  along the top edge and one in the lower left corner, and the pin placer
  put the clock pin near the upper left corner.
* CTS balanced the register tree against the clock tree delay of the cursor
  model, which it takes from the slow library (1.46 to 1.52 ns). The clock
  net of the cursors had 3.6 mm of average sink wire and reached their pins
  1.28 to 1.58 ns after the edge at the slow corner. Ten delay buffers ahead
  of a register tree six buffers deep then clocked the flops 2.76 to 3.09 ns
  after the edge at the slow corner and 1.48 to 1.77 ns at the fast corner,
  against inputs that may change from 0.59 ns. The hold repair started at
  -2.014 ns on 3,673 endpoints, the worst of them input paths into the
  ``job_o`` registers, and stopped at its limit of 8,232 buffers
  (RSZ-0060).
* The worst setup path runs from ``hold_valid_o`` of one cursor through the
  write arbiter, the stall and the beat take to ``step_i`` of another. The
  cursor model gives ``hold_valid_o`` 2.6 to 3.1 ns after its clock pin and
  requires ``step_i`` 4.18 ns before the next edge at its clock pin, which
  leaves the logic of pbd_rrec about 3.5 ns at the slow corner. On the large
  die the path took 7.75 ns (-4.634 ns before repair, -3.133 ns after).
  Timed without wires, the same logic and buffers of a later placement
  leave +0.76 ns, so the distance is the cause.

The layout now has a fixed die of 1,740 um (``syn/config.mk``), with the
cursors in the corners of the core, 40 um in from its edges
(``syn/rrec_macros.tcl``). Each cursor is turned so that its clock, step
and control pins face the cross between them, where the write arbiter lies.
The clock pin is fixed at the middle of the bottom edge
(``syn/rrec_pins.tcl``), and CTS takes the clock pins of the cursors as
plain sinks of one tree (``-no_insertion_delay``). The cursors are timed
through their models either way, so the skew between the flops of
pbd_rrec and those inside a cursor is seen by every check at its ports.

The trials below ran the flow's steps up to CTS (``make -f
$FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk DESIGN_NAME=pbd_rrec cts``
with ``NUM_CORES=1``) from the synthesized netlist of that run. The clock
arrivals and the setup slack were read with OpenSTA from the database that
CTS wrote, with placement parasitics. The earlier run wrote no database, so
its arrivals come from CTS run again on its placement.

=================== ======== ====== ========== ============= ======== ===========
Trial               Die      Band   Clock pin  Flop clock    Hold     Setup after
                                               (fast)        buffers  CTS
=================== ======== ====== ========== ============= ======== ===========
Earlier run         2,340 um placer corner     1.48-1.77 ns  8,232    -3.133 ns
No balancing        1,740 um 120 um corner     0.93-1.45 ns  6,801    -1.788 ns
Clock pin fixed     1,740 um 120 um middle     0.66-1.35 ns  4,852    -1.426 ns
Band of 60 um       1,740 um 60 um  middle     0.64-1.31 ns  4,002    -0.626 ns
Band of 40 um       1,740 um 40 um  middle     0.66-1.15 ns  3,072    -0.019 ns
Smaller die         1,680 um 60 um  middle     0.59-1.20 ns  3,833    -1.244 ns
Larger die          2,000 um 150 um middle     0.80-1.49 ns  5,254    -2.392 ns
=================== ======== ====== ========== ============= ======== ===========

Every trial after the first one runs without balancing. All of them
repaired hold completely. The setup of the earlier run is the figure at
which its repair stopped. In the kept setup (band of 40 um) two ``step_i``
endpoints keep -0.019 and -0.007 ns, which is left to the repair after
global routing. On the same placement, CTS with balancing put six delay
buffers ahead of the register tree, clocked the flops 0.89 to 1.39 ns after
the edge at the fast corner and more than tripled the hold violation
(-860 ns in all, against -267 ns without balancing, with the flow's margin
of 0.2 ns).

The kept setup does not route well. In the full flow (``make
pnr-pbd_rrec``) global routing still had overflow after its first 30
congestion iterations and went on with the non-default rule of the clock
nets dropped. Its congestion report after 25 iterations, which stops at
20,000 entries, lists about 33,000 units of overflow over the cursors,
where no track is free, 6,700 in the cross, 3,200 in the band and 2,500 at
the cursor edges. Every cursor has 157 to 208 ``hold_seg_o`` pins on each
side, so the two sides that face the band need its tracks, and a band of
40 um holds only about 80 horizontal tracks at the flow's capacity
adjustment. The larger die of the last row leaves 150 um, but the cursors
and the logic then lie further apart and ``step_i`` misses setup by
2.4 ns, so no trial has yet met both. Its global routing was not run.
