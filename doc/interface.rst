..
   ============================================================================
   interface.rst : ports, registers, formats and behaviour at the boundary
   ============================================================================

######################################
Pawcatuck-BDM Interface Specification
######################################

1 Design
========

Pawcatuck-BDM demodulates and decodes the bursts of one MF-TDMA return carrier
of 0.25 to 8 Msym/s. One instance serves one carrier. It receives samples at
two samples per symbol, fetches a plan of slot descriptors from memory, and
writes one report for every descriptor and a payload for every decoded burst
into rings in memory. Bursts use pi/2-BPSK, QPSK, 8PSK or 16APSK with the 5G NR
LDPC codes of base graphs 1 and 2 at lifting sizes up to 128. A burst carries
one code block, or up to nine code blocks when its payload does not fit one.

The instance runs on one clock (``clk_i``, 96 MHz) with one asynchronous
active-low reset (``rst_ni``). There is no other clock or reset domain.

Samples are written into a circular buffer of 16,384 samples at the address
given by their 48-bit sample counter. Each descriptor fetched from the plan ring
becomes one slot, which is accepted or rejected and then travels through the
stages in ring order. For an accepted slot the instance searches the preamble,
estimates timing, frequency and phase, demodulates the burst, recovers the
code blocks and decodes them. Every descriptor yields exactly one report, in
ring order. No payload is marked good unless the LDPC syndrome of every code
block and every CRC pass.

2 Ports
=======

The top-level module is ``pbd_top``. Port names end in ``_i`` for inputs and
``_o`` for outputs.

2.1 Clock and reset
-------------------

The clock and reset ports are listed below.

========== ===== ===== ====================================================
Port       Dir   Width Description
========== ===== ===== ====================================================
clk_i      in    1     Clock, 96 MHz
rst_ni     in    1     Asynchronous reset, active low, released
                       synchronously inside the instance
========== ===== ===== ====================================================

The behaviour around reset is given in section 9.6.

2.2 Sample stream
-----------------

Samples arrive on an AXI4-Stream subordinate port, one complex sample per
transfer, at two samples per symbol. The ports are listed below.

================ ===== ===== ===============================================
Port             Dir   Width Description
================ ===== ===== ===============================================
s_axis_tvalid_i  in    1     Sample valid
s_axis_tready_o  out   1     Sample accepted
s_axis_tdata_i   in    24    Q in [23:12], I in [11:0], two's complement
s_axis_tuser_i   in    48    Sample counter of this sample
================ ===== ===== ===============================================

Once initialization is complete (``STATUS.init_done`` is 1),
``s_axis_tready_o`` is held high and every sample is written, whether or not
the instance is enabled. Sample writes never stall. The sample counter of
consecutive transfers normally increases by one, modulo 2^48. A transfer whose
counter is not the previous counter plus one is a gap, forward or backward,
and the gap lies at the counter of that transfer. A gap increments the gap
counter, and every slot that reads it is dropped (section 9.1).
The first transfer after reset is not a gap. Counters skipped by a forward
jump are never written, and the write counter moves past them at once, so the
overflow rule of section 9.2 applies to the jump like any other advance. The
buffer still holds older samples at the skipped counters, so every slot that
reads a skipped counter is dropped with GAP as well.

The skipped counters of the last four forward jumps are held as ranges, each
until the write counter is 16,384 or more past its end. A fifth jump while
four ranges are held pushes out the oldest, and the end of that range becomes
the skip floor, held on the same terms. While the floor is held, a slot whose
remaining reads start below it is dropped with GAP even where they meet no
skipped counter. A backward jump does not shorten a held range, so a slot that
reads counters written again inside one is dropped too.

The write counter is the counter of the last accepted sample plus one. It is
readable through ``SAMPLE_CNT_LO`` and ``SAMPLE_CNT_HI`` and drives the
lateness, queue release and overflow rules.

The accuracy bounds of section 4.5 and the detection metric of section 7.2
hold for bursts whose signal, without the noise, has a complex sample RMS of
100 to 900 LSB at this port.

2.3 AXI4 manager
----------------

One AXI4 manager port carries descriptor fetches (read channels, pbd_plan) and
payload and report writes (write channels, pbd_out). The two directions are
independent. The ports are listed below.

================ ===== ===== ===============================================
Port             Dir   Width Description
================ ===== ===== ===============================================
m_axi_awvalid_o  out   1     Write address valid
m_axi_awready_i  in    1     Write address ready
m_axi_awid_o     out   4     Write ID, always 1
m_axi_awaddr_o   out   40    Write address
m_axi_awlen_o    out   8     Beats minus one, at most 15
m_axi_awsize_o   out   3     Always 3 (8 bytes)
m_axi_awburst_o  out   2     Always INCR (01)
m_axi_wvalid_o   out   1     Write data valid
m_axi_wready_i   in    1     Write data ready
m_axi_wdata_o    out   64    Write data
m_axi_wstrb_o    out   8     Byte strobes
m_axi_wlast_o    out   1     Last beat of a burst
m_axi_bvalid_i   in    1     Write response valid
m_axi_bready_o   out   1     Write response ready
m_axi_bid_i      in    4     Write response ID
m_axi_bresp_i    in    2     Write response
m_axi_arvalid_o  out   1     Read address valid
m_axi_arready_i  in    1     Read address ready
m_axi_arid_o     out   4     Read ID, always 0
m_axi_araddr_o   out   40    Read address
m_axi_arlen_o    out   8     Beats minus one, at most 15
m_axi_arsize_o   out   3     Always 3 (8 bytes)
m_axi_arburst_o  out   2     Always INCR (01)
m_axi_rvalid_i   in    1     Read data valid
m_axi_rready_o   out   1     Read data ready
m_axi_rid_i      in    4     Read data ID
m_axi_rdata_i    in    64    Read data
m_axi_rresp_i    in    2     Read response
m_axi_rlast_i    in    1     Last read beat
================ ===== ===== ===============================================

Every burst is an INCR burst of 8-byte beats, at most 16 beats long, and never
crosses a 4 KB boundary. Reads use ID 0 and writes use ID 1, so responses of
each direction return in order. Cache, protection, lock, QoS and region
signals are not ports and take their AXI defaults in the interconnect.

A descriptor fetch reads one to eight descriptors (2 to 16 beats) starting at
the descriptor with index ``DESC_CONS``. A fetch never passes the end of the
ring. A fetch is issued only while the slot queue has room for every
descriptor it asks for.

A payload is written as bursts of at most 16 beats in address order. Its report
is written as one burst of 4 beats. Up to four write bursts are outstanding.
Data beats carry all strobes set. The only beats with strobes clear are the
remaining beats of a payload burst whose slot was flushed after the burst began
(section 9.3). A write or read response of SLVERR or DECERR is an error
response. Its effect is given in section 9.1.

2.4 AXI4-Lite subordinate
-------------------------

The registers of section 3 sit on a 32-bit AXI4-Lite subordinate with a 12-bit
byte address. The ports are listed below.

================= ===== ===== ==============================================
Port              Dir   Width Description
================= ===== ===== ==============================================
s_axil_awvalid_i  in    1     Write address valid
s_axil_awready_o  out   1     Write address ready
s_axil_awaddr_i   in    12    Write byte address
s_axil_wvalid_i   in    1     Write data valid
s_axil_wready_o   out   1     Write data ready
s_axil_wdata_i    in    32    Write data
s_axil_wstrb_i    in    4     Byte strobes
s_axil_bvalid_o   out   1     Write response valid
s_axil_bready_i   in    1     Write response ready
s_axil_bresp_o    out   2     Write response
s_axil_arvalid_i  in    1     Read address valid
s_axil_arready_o  out   1     Read address ready
s_axil_araddr_i   in    12    Read byte address
s_axil_rvalid_o   out   1     Read data valid
s_axil_rready_i   in    1     Read data ready
s_axil_rdata_o    out   32    Read data
s_axil_rresp_o    out   2     Read response
================= ===== ===== ==============================================

A write changes only the bytes whose strobe is set, except that a write to
``COMMIT`` takes bits [15:0] whatever the strobes. An address whose bits [1:0]
are not zero is unmapped. An access to an unmapped address returns SLVERR, and
a read there returns zero. A write to a read-only register is ignored and
returns OKAY. The cases in which a write to a mapped register is refused with
SLVERR are given in section 3.1.

2.5 Interrupt
-------------

``irq_o`` is a level interrupt, high while any bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. It is low during reset.

3 Registers
===========

3.1 Access rules
----------------

Each register has one of the access types below.

====== ======================================================================
Access Meaning
====== ======================================================================
RO     Read only. Writes are ignored with OKAY.
RW     Read and write at any time.
ST     Static. Written only while ``CTRL.enable`` is 0. A write while
       enabled is refused with SLVERR and leaves the register unchanged.
       Reads are always allowed.
SH     Shadow. Written only while no set is pending (``STATUS.pending`` is
       0). A write while pending is refused with SLVERR and leaves the
       register unchanged. Reads return the shadow value, not the bank in
       use.
W1C    Write 1 to clear. Writing 0 leaves a bit unchanged.
WO     Write only. Reads return zero.
====== ======================================================================

Static registers hold the ring addresses and sizes, the payload slot size,
the matched-filter coefficient sets, the watchdog limits and the scrub
interval. Hardware checks only ``CTRL.enable``. Software clears
``CTRL.enable`` and then waits for the instance to drain (``STATUS.idle`` is 1
and ``RPT_PROD`` equals ``DESC_CONS``) before it changes a static register,
because slots already fetched still use them.

Shadow registers hold the per-superframe processing parameters. Software
writes the shadow set and then writes ``COMMIT`` with the superframe number
from which the set applies. The commit is described in section 3.4.

Reading ``SAMPLE_CNT_LO`` latches bits [47:32] of the write counter into
``SAMPLE_CNT_HI``, so a read of LO followed by a read of HI returns one
consistent 48-bit value. A read of HI without a preceding read of LO returns
the value latched last.

3.2 Register map
----------------

The register map is given below. Reset values are those after ``rst_ni``.
Unlisted addresses are unmapped.

============ ================== ====== =========== ==========================
Address      Name               Access Reset       Description
============ ================== ====== =========== ==========================
0x000        ID                 RO     0x5042444D  Block identifier
0x004        VERSION            RO     0x00010000  Interface version
0x008        CTRL               RW     0x00000000  Enable and flush
0x00C        STATUS             RO     see 3.3     Instance status
0x010        SAMPLE_CNT_LO      RO     0x00000000  Write counter [31:0]
0x014        SAMPLE_CNT_HI      RO     0x00000000  Write counter [47:32]
0x018        SUPERFRAME         RO     0x00000000  Current and pending
                                                   superframe numbers
0x020        DESC_BASE_LO       ST     0x00000000  Descriptor ring base
                                                   [31:0]
0x024        DESC_BASE_HI       ST     0x00000000  Descriptor ring base
                                                   [39:32]
0x028        DESC_SIZE          ST     0x00000000  Descriptor ring entries
0x02C        DESC_PROD          RW     0x00000000  Descriptor producer index
                                                   (doorbell)
0x030        DESC_CONS          RO     0x00000000  Descriptor consumer index
0x040        RPT_BASE_LO        ST     0x00000000  Report ring base [31:0]
0x044        RPT_BASE_HI        ST     0x00000000  Report ring base [39:32]
0x048        PAY_BASE_LO        ST     0x00000000  Payload ring base [31:0]
0x04C        PAY_BASE_HI        ST     0x00000000  Payload ring base [39:32]
0x050        RING_SIZE          ST     0x00000000  Report and payload ring
                                                   entries
0x054        RPT_PROD           RO     0x00000000  Report producer index
0x058        RPT_CONS           RW     0x00000000  Report consumer index
0x05C        PAY_SLOT           ST     0x00000000  Payload slot size
0x060        IRQ_ENABLE         RW     0x00000000  Interrupt enables
0x064        IRQ_STATUS         W1C    0x00000000  Interrupt status
0x068        IRQ_COALESCE       RW     0x00000000  Report interrupt
                                                   coalescing
0x070        SCRUB_INTERVAL     ST     0x00000000  Cycles between scrub
                                                   steps, 0 is off
0x080-0x098  WDOG_LIMIT[0..6]   ST     0x00000000  Watchdog limit per stage
0x100        SH_MF_SEL          SH     0x00000000  Coefficient set select
0x104-0x110  SH_DET_THR[0..3]   SH     see 3.3     Detection threshold per
                                                   preamble length
0x114        SH_COLL_RATIO      SH     0x00008000  Collision ratio
0x118        SH_UW_THR          SH     0x00000002  Unique-word error limit
0x11C        SH_LOOP_GAIN       SH     0x00010100  Phase loop gains
0x120        SH_APSK_RADII      SH     0x486E196A  16APSK ring radii
0x124        SH_LLR_SCALE       SH     0x00000100  LLR scale
0x128        SH_DEC_CTRL        SH     0x00001401  Decoder control
0x140        COMMIT             RW     0x00000000  Commit the shadow set
0x200-0x234  CNT[0..13]         RO     0x00000000  Statistics counters
0x400-0x5C0  MF_COEF[s][t]      ST     0x00000000  Matched-filter
                                                   coefficients
============ ================== ====== =========== ==========================

Register ``n`` of an indexed group is at the first address plus ``4 n``. The
matched-filter coefficient ``t`` of set ``s`` is at ``0x400 + 0x80 s + 4 t``,
and addresses of the range 0x400-0x5C0 with ``t`` above 16 are unmapped.
The shadow set and both active banks reset to the values in the table, which
give roll-off set 0, 20 iterations with early stop and a 16APSK ring ratio of
2.85. Every coefficient register resets to zero, so after reset software must
load the coefficient sets before it enables the instance.

3.3 Register fields
-------------------

The fields of the control and status registers are given below. Bits not
listed read as zero and are ignored on write.

================= ======= ======= ===========================================
Register          Bits    Access  Field
================= ======= ======= ===========================================
CTRL              [0]     RW      ``enable``. 1 allows descriptor fetch.
CTRL              [1]     RW      ``flush``. Writing 1 starts a flush.
                                  Reads as 1 while a flush is active.
STATUS            [0]     RO      ``idle``. No fetch outstanding, no stage
                                  from pbd_detect to pbd_ldpc holds a slot
                                  and both LLR buffers belong to rate
                                  recovery. A finished or flushed slot
                                  that waits at a stage output for pbd_out
                                  is held, so the bit can read 0 after a
                                  flush has ended. Slots can still wait in
                                  the slot queue.
STATUS            [1]     RO      ``flush_active``
STATUS            [2]     RO      ``init_done``. Every RAM clear has finished.
STATUS            [3]     RO      ``pending``. A committed set waits for its
                                  superframe.
STATUS            [4]     RO      ``epoch``. Bank used by the newest accepted
                                  superframe.
STATUS            [5]     RO      ``kept``. The last superframe change
                                  copied the bank in use unchanged, so a
                                  set may still be pending.
SUPERFRAME        [15:0]  RO      Current superframe number
SUPERFRAME        [31:16] RO      Pending superframe number, or the last
                                  number committed when none is pending
DESC_BASE_LO      [31:0]  ST      Address bits [31:0], 128-byte aligned
DESC_BASE_HI      [7:0]   ST      Address bits [39:32]
DESC_SIZE         [15:0]  ST      Entries, a power of two from 8 to 32,768
DESC_PROD         [15:0]  RW      Index of the next descriptor software will
                                  post, free running
DESC_CONS         [15:0]  RO      Index of the next descriptor to fetch, free
                                  running
RPT_BASE_LO       [31:0]  ST      Address bits [31:0], 32-byte aligned
RPT_BASE_HI       [7:0]   ST      Address bits [39:32]
PAY_BASE_LO       [31:0]  ST      Address bits [31:0], aligned to the
                                  payload slot size
PAY_BASE_HI       [7:0]   ST      Address bits [39:32]
RING_SIZE         [15:0]  ST      Entries, a power of two from 2 to 32,768
RPT_PROD          [15:0]  RO      Index of the next report to write, free
                                  running
RPT_CONS          [15:0]  RW      Index of the next report software will
                                  read, free running
PAY_SLOT          [1:0]   ST      Payload slot size, see below
IRQ_ENABLE        [4:0]   RW      One enable per ``IRQ_STATUS`` bit
IRQ_STATUS        [0]     W1C     ``report``. Coalesced report event.
IRQ_STATUS        [1]     W1C     ``error``. AXI write error response
                                  or uncorrectable ECC error.
IRQ_STATUS        [2]     W1C     ``watchdog``. A watchdog expired.
IRQ_STATUS        [3]     W1C     ``flush_done``. A flush ended.
IRQ_STATUS        [4]     W1C     ``drop``. A sample counter gap, or a
                                  slot dropped for overflow.
IRQ_COALESCE      [15:0]  RW      Report count threshold, 0 and 1 mean every
                                  report
IRQ_COALESCE      [31:16] RW      Timeout in units of 256 cycles, 0 is none
SCRUB_INTERVAL    [31:0]  ST      Cycles between scrub steps, 0 is off
WDOG_LIMIT[n]     [31:0]  ST      Limit in cycles for stage ``n``, 0 is off
COMMIT            [15:0]  RW      Superframe from which the shadow set
                                  applies. Reads the pending number, or
                                  the last number committed when none is
                                  pending.
COMMIT            [16]    RO      Reads 1 while a set is pending.
================= ======= ======= ===========================================

The reset value of ``STATUS`` is 0x00000001 until the RAM clears finish and
0x00000005 after.

``PAY_SLOT`` sets the size of every payload slot, as listed below. It reads
back the value written, including the reserved value.

======== ======================================
PAY_SLOT Slot size
======== ======================================
0        512 bytes
1        1,024 bytes
2        2,048 bytes
3        Reserved, used as 512 bytes
======== ======================================

The shadow register fields are given below. Each set of values is copied into
one of two banks at a superframe change, and every slot uses the bank of its
own epoch.

================= ======= ===========================================
Register          Bits    Field
================= ======= ===========================================
SH_MF_SEL         [1:0]   Coefficient set used by the matched filter
SH_DET_THR[n]     [15:0]  Threshold on the normalized detection metric
                          for P = 32 (n+1), unsigned Q0.16. Reset
                          values 0x451F, 0x35C3, 0x28F6 and 0x228F
                          (0.27, 0.21, 0.16 and 0.135) for n = 0 to 3
SH_COLL_RATIO     [15:0]  Second-peak ratio for a collision, unsigned
                          Q0.16
SH_UW_THR         [4:0]   Largest number of unique-word symbol errors
                          for ``uw_ok``
SH_LOOP_GAIN      [15:0]  Proportional gain of the phase loop, unsigned
                          Q0.16
SH_LOOP_GAIN      [31:16] Integral gain of the phase loop, unsigned
                          Q0.16. Both gains scale the phase detector
                          output Im(y conj(d)), which follows the sine
                          of the phase error. The reset values are the
                          gains of the target measurements. In a burst
                          without pilots the loop uses the larger of
                          each register gain and an acquisition gain.
                          The acquisition gains start at 0x1000
                          (proportional) and 0x0040 (integral) after
                          the preamble, and they are halved
                          (proportional) and quartered (integral)
                          every 256 symbols until they reach 0x0020
                          and 0. A 16APSK burst whose preamble Es/N0
                          is below 13 dB, with P = 32 (n+1), starts
                          at 0x1000 >> n and 0x0040 >> 2n instead.
SH_APSK_RADII     [15:0]  Inner radius r1, unsigned Q2.14
SH_APSK_RADII     [31:16] Outer radius r2, unsigned Q2.14
SH_LLR_SCALE      [15:0]  Multiplier after noise scaling, unsigned Q8.8
SH_DEC_CTRL       [0]     Early stop on a zero syndrome
SH_DEC_CTRL       [13:8]  Largest number of iterations, 1 to 32, 0
                          means 32
================= ======= ===========================================

The watchdog limits are indexed by stage as below.

===== ==================
Index Stage
===== ==================
0     pbd_detect
1     pbd_estim
2     pbd_track
3     pbd_demap
4     pbd_rrec
5     pbd_ldpc
6     pbd_out
===== ==================

The statistics counters are 32 bits wide and add one per event, also for
events in the same cycle. They wrap through zero and are cleared only by
reset. They are listed below.

======== ============= ==================================================
Address  Index         Counts
======== ============= ==================================================
0x200    0             Reports written
0x204    1             Reports with outcome GOOD
0x208    2             Reports with outcome BAD
0x20C    3             Reports with outcome NOT_DETECTED
0x210    4             Reports with the collision flag
0x214    5             Reports with outcome REJECTED
0x218    6             Reports with outcome DROPPED
0x21C    7             Reports with outcome FLUSHED
0x220    8             AXI write error responses
0x224    9             Reports with either ECC flag
0x228    10            Read accesses with a single-bit ECC error (9.5.2)
0x22C    11            Read accesses with a double-bit ECC error (9.5.2)
0x230    12            Watchdog expiries
0x234    13            Sample counter gaps
======== ============= ==================================================

The matched filter has 33 symmetric taps, of which 17 are stored per set. Tap
``t`` (0 to 16) of a set holds bits [15:0], signed Q1.15, and weights the
samples 16 - ``t`` places either side of the centre, so tap 16 is the centre
tap. The four sets are meant for roll-off factors of 0.05, 0.1, 0.2 and 0.35.

The taps below are the sets for which the timing estimate is calibrated
(section 4.5), in decimal. Sets 2 and 3 are the root-raised-cosine filters of
their roll-off cut to 33 taps. The root-raised-cosine filters of roll-off
0.05 and 0.1 are too long for 33 taps, so sets 0 and 1 hold the 33-tap
filters of least intersymbol interference after a root-raised-cosine
transmit filter of their roll-off. Every set has unit energy.

===== ======= ======= ======= =======
Tap   Set 0   Set 1   Set 2   Set 3
===== ======= ======= ======= =======
0         379     172     -68      71
1         -92     -19     169     -91
2        -751    -452     -27       6
3         632     350    -158      87
4         700     526     184    -136
5       -1005    -676      30      64
6        -645    -580    -393     174
7        1399    1084     283    -269
8         605     626     634      47
9       -1933   -1666    -879     222
10       -579    -664    -874    -590
11       2828    2628    1967     594
12        562     692    1079    1323
13      -4837   -4720   -4281   -3132
14       -552    -710   -1218   -1962
15      14687   14679   14531   14083
16      23653   23876   24438   25387
===== ======= ======= ======= =======

The report interrupt follows ``IRQ_COALESCE``. Each report written adds one to
a pending count. ``IRQ_STATUS.report`` is set when the pending count reaches
the threshold, or when the timeout expires with at least one report pending.
The timeout runs from the first pending report. Writing 1 to
``IRQ_STATUS.report`` clears the bit and the pending count, whether or not the
bit is set, and a report written in the same cycle is counted after the clear.

3.4 Superframe commit
---------------------

Two banks hold the processing parameters in use. The epoch bit names the bank
used by the newest slots. Every slot carries the epoch at which it was
accepted, and every stage reads the bank of that epoch.

A commit proceeds as follows:

1. Software writes the shadow registers while ``STATUS.pending`` is 0.
2. Software writes ``COMMIT`` with superframe number S. The set becomes
   pending, ``SUPERFRAME[31:16]`` reads S and ``STATUS.pending`` is 1.
3. pbd_plan meets the first parity-good descriptor whose superframe number X
   differs from the current number C. If (X - S) mod 2^16 < 2^15, so X equals
   or has passed S, the pending set is copied into the bank not in use and
   ``STATUS.pending`` clears. Otherwise the bank in use is copied unchanged
   into the other bank and the set stays pending.
4. The epoch flips and C becomes X.

After reset no superframe is current (``SUPERFRAME`` reads zero), so the
first parity-good descriptor after reset always counts as a change. A descriptor
rejected for a parity or fetch error can neither cause nor lose a change.
A descriptor rejected for any other reason does count, because its superframe
number is known to be good. If slots of the older epoch are still in flight,
so that the target bank is in use, pbd_plan holds the descriptor until they
retire. The change, and with it the choice between the pending set and the
bank in use, takes effect when the held descriptor is released, which can be
well after its fetch. ``SUPERFRAME[15:0]`` shows when it has happened.

A set must be committed before the doorbell that posts the first descriptor of
its superframe. A write to ``COMMIT`` while a set is pending is refused with
SLVERR.

4 Rings and memory layouts
==========================

4.1 Descriptor ring
-------------------

Descriptor ``i`` is the 16 bytes at ``DESC_BASE + 16 (i mod DESC_SIZE)``.
Software writes descriptors into memory and then advances ``DESC_PROD``.
While ``CTRL.enable`` is 1, pbd_plan fetches descriptors ``DESC_CONS`` up to
``DESC_PROD - 1`` in order and advances ``DESC_CONS`` as it reads them. An
entry is free for software to reuse once ``DESC_CONS`` has passed it.
Software must keep ``(DESC_PROD - DESC_CONS) mod 2^16`` at most
``DESC_SIZE``.

Multi-byte values in memory are little-endian. Bits [63:0] of a descriptor or
report form the 64-bit word at the lowest address.

4.2 Descriptor
--------------

The 128-bit descriptor is laid out as below.

========== ============ =====================================================
Bits       Field        Meaning
========== ============ =====================================================
[47:0]     start        Sample counter on which preamble symbol 0 is centred
[60:48]    nsym         Burst length N in symbols, 64 to 4,096
[63:61]    rsvd0        Reserved, must be 0
[65:64]    modulation   0 pi/2-BPSK, 1 QPSK, 2 8PSK, 3 16APSK
[67:66]    pre          Preamble length P = 32 (pre + 1)
[68]       pilots       1 inserts pilot blocks
[69]       contention   1 marks a contention slot
[71:70]    rv           Redundancy version, must be 0
[85:72]    a_bits       Payload length A in bits, 1 to 16,383
[95:86]    rsvd1        Reserved, must be 0
[111:96]   superframe   Superframe number
[126:112]  user_tag     Copied to the report
[127]      parity       Even parity, the XOR of all 128 bits is 0
========== ============ =====================================================

The parity covers every bit of the descriptor, including the superframe
number.

4.3 Report and payload rings
----------------------------

The report and payload rings share ``RING_SIZE`` and one index. The report
with index ``i`` is the 32 bytes at ``RPT_BASE + 32 (i mod RING_SIZE)``, and
its payload starts at ``PAY_BASE + L (i mod RING_SIZE)``, L being the payload
slot size in bytes that ``PAY_SLOT`` selects. ``PAY_BASE`` must be aligned to
L, so that no payload slot crosses a 4 KB boundary. The ring is full
when ``(RPT_PROD - RPT_CONS) mod 2^16`` equals ``RING_SIZE``, and pbd_out then
waits. Software reads reports from ``RPT_CONS`` up to ``RPT_PROD - 1`` and
hands entries back by advancing ``RPT_CONS``. It must never advance
``RPT_CONS`` past ``RPT_PROD``.

For each slot, pbd_out writes the payload if there is one and waits for every
write response, then writes the report and waits for its response, then
advances ``RPT_PROD`` and counts the report towards the interrupt. When
software sees ``RPT_PROD`` pass an index, the report and payload of that index
are in memory. pbd_out handles one slot at a time, so no write of a slot
starts before ``RPT_PROD`` has passed the slot before it.

4.4 Report
----------

The 256-bit report is laid out as below. Word ``w`` holds bits
[64 w + 63 : 64 w].

========= ==== ========== ================== ================================
Bits      Word Word bits  Field              Meaning
========= ==== ========== ================== ================================
[47:0]    0    [47:0]     start              From the descriptor
[62:48]   0    [62:48]    user_tag           From the descriptor
[63]      0    [63]       epoch              Bank used by the slot
[79:64]   1    [15:0]     superframe         From the descriptor
[82:80]   1    [18:16]    outcome            See below
[86:83]   1    [22:19]    reason             See below
[87]      1    [23]       payload_good       Payload passed every check
[88]      1    [24]       crc_ok             Every code block passed its
                                             own CRC and the payload
                                             passed CRC24A
[89]      1    [25]       syndrome_ok        The final hard decisions of
                                             every code block satisfy
                                             every parity check
[90]      1    [26]       esn0_valid         ``esn0`` holds an estimate
[91]      1    [27]       collision          Collision decided
[92]      1    [28]       uw_ok              ``uw_errors`` at most
                                             ``SH_UW_THR``
[93]      1    [29]       ecc_corrected      A corrected ECC error touched
                                             the slot
[94]      1    [30]       ecc_uncorrectable  An uncorrectable ECC error
                                             touched the slot
[95]      1    [31]       axi_error          A payload write got an error
                                             response
[100:96]  1    [36:32]    uw_errors          Unique-word symbols in error
[106:101] 1    [42:37]    iterations         Decoder iterations run, the
                                             largest count of any code
                                             block
[108:107] 1    [44:43]    modulation         From the descriptor
[109]     1    [45]       bg2                1 for base graph 2
[117:110] 1    [53:46]    zc                 Lifting size
[127:118] 1    [63:54]    drift              Timing drift in 2^-22 symbol
                                             per symbol, signed, saturated
                                             to plus or minus 511
[143:128] 2    [15:0]     esn0               Es/N0 in dB, signed Q7.8
[159:144] 2    [31:16]    timing             Timing offset in 1/256 symbol,
                                             signed
[175:160] 2    [47:32]    freq               Carrier offset over symbol
                                             rate, signed Q0.16
[191:176] 2    [63:48]    phase              Carrier phase, pi is 2^15
[207:192] 3    [15:0]     ring_index         Index of this report, free
                                             running
[223:208] 3    [31:16]    peak               Peak normalized metric,
                                             unsigned Q0.16
[239:224] 3    [47:32]    second             Second normalized metric,
                                             unsigned Q0.16
[243:240] 3    [51:48]    cb_failed          Code blocks that failed their
                                             syndrome or their own CRC
[247:244] 3    [55:52]    cb_last            Number of code blocks C,
                                             less one
[255:248] 3    [63:56]    rsvd3              Zero
========= ==== ========== ================== ================================

The measurements are defined as follows. The received burst is modelled as
``r_k = a s_k exp(j (2 pi f k + phi))`` at the time ``start + 2 (k + tau)``
in samples, where ``k`` counts symbols from preamble symbol 0. ``timing`` is
``round(256 tau)``, ``freq`` is ``round(65536 f)`` with ``f`` in cycles per
symbol (2% of the symbol rate is 1311), and ``phase`` is ``phi`` scaled so that
pi is 2^15. With a symbol-rate offset the time of symbol ``k`` is
``start + 2 (k (1 + d) + tau)`` samples, and ``drift`` is ``round(2^22 d)``
(50 ppm is 210). ``esn0`` is ``10 log10`` of the ratio of symbol energy to noise
variance, estimated data-aided from the preamble, pilots and postamble. It is
valid whenever the burst was detected and demodulated, whether or not it
decoded. The accuracy of these fields is given in section 4.5.

The outcome codes are listed below.

===== ============= ==========================================================
Value Outcome       Meaning
===== ============= ==========================================================
0     GOOD          Decoded, payload written and good
1     BAD           Decoded, payload written and not good
2     NOT_DETECTED  No burst found, no payload
3     REJECTED      Descriptor rejected, no payload
4     DROPPED       Slot dropped whole, no payload or part of one
                    (4.6)
5     FLUSHED       Slot abandoned by a flush, no payload or part of
                    one (4.6)
===== ============= ==========================================================

The reason codes, and the outcome that each one gives, are listed below.

===== ============= ============= =============================================
Value Reason        Outcome       Cause
===== ============= ============= =============================================
0     NONE          GOOD or BAD   Decoded
1     PARITY        REJECTED      Descriptor parity error
2     FETCH         REJECTED      Error response on the descriptor fetch
3     UNSUPPORTED   REJECTED      Entry outside the supported set (6.5)
4     LATE          REJECTED      Search window no longer held whole
5     OVERLAP       REJECTED      Starts before the previous accepted entry
                                  ends
6     GAP           DROPPED       Gap or skipped counter read by the slot
7     OVERFLOW      DROPPED       Samples overwritten before the second pass
8     FLUSH         FLUSHED       Abandoned by a flush
9     NOT_DETECTED  NOT_DETECTED  Below threshold, or zero metric or energy
===== ============= ============= =============================================

A code block fails when the final hard decisions of its decode do not satisfy
every parity check, or do not pass its own CRC, which is CRC24B when C > 1 and
CRC24A when C = 1 (section 6.6). ``cb_failed`` counts the failed blocks, so it
is 0 or 1 when C = 1. ``crc_ok`` is 1 when no block fails its own CRC and,
when C > 1, the payload and its CRC24A, taken from the blocks in order, also
pass CRC24A. ``syndrome_ok`` is 1 when the hard decisions of every block
satisfy every parity check.

The outcome of a decoded slot is GOOD exactly when ``payload_good`` is 1, and
``payload_good`` is 1 only when all of the following hold:

* ``syndrome_ok`` is 1
* ``crc_ok`` is 1
* pbd_out recomputes CRC24A on the words it writes and finds it correct
* at least one channel LLR of the slot was nonzero.

The ECC flags and ``axi_error`` never change the outcome. Fields belonging to a
stage that the slot did not reach read as zero. The descriptor copies
(``start``, ``user_tag``, ``superframe``, ``modulation``) hold the fetched
values for every outcome, and are undefined for reason FETCH. The report holds
no copy of A, which software keeps with the descriptor it posted. The
measurement fields of a DROPPED or FLUSHED slot are not defined, and neither
are its ``esn0_valid``, ``uw_ok``, ``uw_errors``, ``collision``, ``crc_ok``,
``syndrome_ok``, ``iterations`` and ``cb_failed``, because they depend on how
far the slot had come before it ended. Its ``payload_good`` is 0. ``epoch`` is
meaningful only for slots that were accepted. ``bg2``, ``zc`` and ``cb_last``
are zero for reasons PARITY, FETCH and UNSUPPORTED. ``peak`` and ``second`` are
valid for every slot that detection searched, including NOT_DETECTED.

4.5 Measurement accuracy
------------------------

The measurement fields of a report are data-aided estimates from the known
symbols of the burst. ``phase`` has no accuracy bound. Each of the other
fields is within a bound set by the known symbols it uses, the Es/N0 of the
burst and the roll-off of the matched filter. The bound is five times the
standard deviation that the Cramér-Rao bound gives for a data-aided estimate
from those symbols, plus one step of the field. With five standard deviations
an efficient estimator exceeds its bound on fewer than one burst in a
million, so that campaigns of thousands of bursts do not fail by chance, and
an estimator somewhat worse than the bound still meets it. The step covers
the rounding of the report and of the value sent.

The bounds hold for every burst reported with ``esn0_valid`` set whose Es/N0 is
0 dB or more (for ``esn0`` up to the limit given below), at an input level
within the range of section 2.2, in white Gaussian noise, with a carrier offset
of up to 2% of the symbol rate, a symbol-rate offset of up to 50 ppm and a
timing offset inside the search window. They also assume that coefficient set
``s`` holds the taps listed for it in section 3.3 (roll-off 0.05, 0.1, 0.2 or
0.35 for ``s`` of 0 to 3), because the timing estimate is calibrated to the
pulse of the set that ``SH_MF_SEL`` selects. A second burst in a contention
slot is not white Gaussian noise, so the bounds do not apply to a slot that
carries two bursts.

The known symbols used by each measurement are listed below. D = N - P/2 - 8
is the distance in symbols between the centres of the preamble and the
postamble.

=========== ===================================================================
Field       Known symbols used
=========== ===================================================================
freq        The preamble, and the postamble under the refinement rule
            below. Pilots do not enter ``freq``, because they serve the
            phase tracking.
timing      The preamble and the postamble, fitted jointly with ``drift`` to
drift       the symbol times of section 4.4.
esn0        The preamble, the postamble and every full pilot block. A pilot
            block cut short by the postamble is not counted.
=========== ===================================================================

The postamble gives the frequency through the phase that it measures across
D, which is known only to within whole cycles, so it is added only where the
preamble estimate predicts that phase well enough. The refinement rule is as
follows.

* The postamble is added to ``freq`` when the Es/N0 estimated from the
  preamble, held at 20 dB, is at least 48 D^2 / P^3 (linear).
* The bound of ``freq`` counts the postamble when the Es/N0 of the burst is at
  least 192 D^2 / P^3 and 48 D^2 / P^3 does not exceed 20 dB. Otherwise it
  counts the preamble alone.

At the threshold the phase across D that a preamble estimate at the
Cramér-Rao bound predicts has a standard deviation of 0.056 cycle. Half a
cycle is therefore 8.9 of them, and still 5 for an estimator whose standard
deviation is 1.8 times the bound, so a wrong branch is taken on fewer than one
burst in a million. The bound counts the postamble only 6 dB above the
threshold, so that the error of the Es/N0 estimate from the preamble does not
decide which bound applies. Between the two levels the postamble only
narrows the error, and the bound of the preamble alone holds.

Let K be the set of indices ``k`` of the known symbols used, L their number,
``m`` their mean and S the sum of ``(k - m)^2`` over K. With rho the Es/N0 of
the burst as a linear ratio and ``a`` the roll-off of the coefficient set in
use, the raised-cosine pulse has the normalized mean-square bandwidth
``xi = 1/12 + a^2 (1/4 - 2/pi^2)``. The standard deviations are given below.

====== ========================================== ================= ==========
Field  Variance                                   Unit              Step
====== ========================================== ================= ==========
freq   ``1 / (8 pi^2 rho S)``                     cycle per symbol  2^-16
timing ``(1/L + m^2/S) / (8 pi^2 xi rho)``        symbol            1/256
drift  ``1 / (8 pi^2 xi rho S)``                  symbol per symbol 2^-22
esn0   ``(10 / ln 10)^2 (1 + 2/rho) / L``         dB                1/256
====== ========================================== ================= ==========

A burst passes when the reported field differs from the value sent by at most
five standard deviations, expressed in steps of the field, plus one step. The
value sent for ``drift`` is saturated like the field. When the carrier phase
also follows a random walk of variance q rad^2 per symbol, the variance of
``freq`` grows by ``q / (4 pi^2)`` times the sum over j >= 1 of
``(sum over k in K with k >= j of (k - m) / S)^2``.

The bound of ``esn0`` holds up to the Es/N0 limit of the coefficient set in
use. The symbols are taken from the filtered samples by a cubic interpolator
at two samples per symbol, whose error grows as the symbol times move away
from the sample grid, and the 33-tap filter adds intersymbol interference of
its own. The matched filter comes before the derotation, so at the low
roll-offs it also cuts into the spectrum of a burst with a large carrier
offset. The estimate sees these errors as added noise of a fixed power
relative to the signal, at an Es/N0 of rho_i or more. Above the limit a
burst passes when the report is at most the bound above the value sent and
at most the bound below ``10 log10(rho rho_i / (rho + rho_i))``. As the
Es/N0 grows, the report therefore levels off at about ``10 log10 rho_i`` or
more, at a level set by the timing offset of the burst and, at the low
roll-offs, by its carrier offset, and never exceeds the value sent by more
than the bound. The limits, and rho_i as a ratio in dB, of the coefficient
sets are listed below. Each rho_i holds at every carrier offset up to 2% of
the symbol rate and every timing offset.

=== ======== ======= ======
Set Roll-off Limit   rho_i
=== ======== ======= ======
0   0.05     10 dB   25 dB
1   0.1      15 dB   30 dB
2   0.2      15 dB   30 dB
3   0.35     15 dB   30 dB
=== ======== ======= ======

Each limit lies 15 dB below rho_i. There the interpolation error lowers the
report by at most 0.14 dB, less than one standard deviation of the estimate
from the largest number of known symbols that a burst can carry (L = 388, for
N = 4,096 and P = 128 with pilots).

These errors reach the other estimates as well. In the variances of ``freq``,
``timing`` and ``drift``, rho is taken as ``rho rho_i / (rho + rho_i)``, with
rho_i of the coefficient set in use. The refinement rule keeps the Es/N0 of
the burst.

The allowed errors at roll-off 0.35 and without phase noise are listed below
for some common bursts, in steps of each field and for ``esn0`` in dB. Above
the limit the ``esn0`` value is the bound at each end of the range given
above.

====== ==== ====== ====== ===== ====== ====== ========
N      P    Pilots Es/N0  freq  timing drift  esn0
====== ==== ====== ====== ===== ====== ====== ========
1,000  32   off    15 dB  128.5 16.7   448.9  3.24 dB
1,000  64   off    15 dB  46.1  12.3   416.3  2.51 dB
1,000  64   on     0 dB   250.7 63.4   2301.6 3.23 dB
1,000  128  on     0 dB   89.3  47.2   2245.0 2.69 dB
1,000  128  on     15 dB  16.9  9.3    406.1  1.60 dB
4,096  128  on     20 dB  10.3  5.5    55.6   1.12 dB
====== ==== ====== ====== ===== ====== ====== ========

Note that the drift of a 1,000-symbol burst is not resolved to 50 ppm (210)
at 15 dB, and that a 32-symbol preamble gives a coarse frequency. Bursts that
need a close frequency or drift report use the longer preambles.

4.6 Payload slot
----------------

The payload bits ``a_0`` to ``a_(A-1)`` are packed most significant bit first
into bytes, so ``a_n`` is bit ``7 - (n mod 8)`` of byte ``floor(n / 8)`` of the
payload slot. The instance writes ``ceil(A / 64)`` 64-bit words from the start
of the slot, and the unused bits of the last word are zero. The payload is
taken from the code blocks in order, without the known bits of block 0 and
without any CRC bits, so the bits of consecutive blocks follow one another
with no gap and a block boundary need not fall on a byte or word boundary.
A payload must fit its slot (section 6.5), so a slot of 512 bytes holds A up
to 4,096, one of 1,024 bytes up to 8,192 and one of 2,048 bytes up to 16,383.

A whole payload is written for outcomes GOOD and BAD. For NOT_DETECTED and
REJECTED the payload slot is left as it was. A DROPPED or FLUSHED slot can
hold part of a payload, because the blocks decoded before the drop or flush
can still be written. Its slot is left as it was when none was written. Its
writes stay within the first ``ceil(A / 64)`` words of the slot, and the
content of the words written is not defined. With C = 1 a DROPPED slot writes
no payload, because a slot is dropped only before its last beat reaches rate
recovery, and its one block reaches the decoder only after that beat.

5 Burst format
==============

5.1 Structure and sample timing
-------------------------------

A burst of N symbols is a preamble of P symbols, a data region of
D = N - P - 16 symbols, and a postamble of 16 symbols (the unique word). P is
32, 64, 96 or 128 from the descriptor. The data region holds data symbols and,
with pilots on, pilot symbols.

Symbol ``k`` of a burst (``k`` = 0 is the first preamble symbol) is nominally
centred on the sample with counter ``start + 2 k``. At that counter the matched
filter output is the optimum sampling instant when the timing offset is zero.
The channel may offset a burst by up to 8 symbols either way plus a fraction.

The following slot boundaries, all sample counters modulo 2^48, are used by
the rules of sections 6.5, 7 and 9:

* The search window covers filtered samples ``start - 16`` to
  ``start + 2 P + 16``, that is 33 timing hypotheses ``h`` from -16 to +16 in
  half-symbol steps.
* The window start is ``start - 32`` in raw samples, the search half-width plus
  the matched-filter half-length.
* The slot end is ``start + 2 N``, exclusive.
* The read span runs from the window start to ``slot end + 34``, exclusive,
  and holds every counter that a slot can read at any timing and symbol-rate
  offset allowed.

A slot reads from its window start to the end of its search window, and a
detected slot reads on to at least 16 samples past the centre of its last
symbol at its detected timing. A slot reads nothing outside its read span.

5.2 Known symbols
-----------------

Preamble, pilot and unique-word symbols are unit-energy QPSK. Bits
``(c_2k, c_2k+1)`` give symbol ``k`` as ``((1 - 2 c_2k) + j (1 - 2 c_2k+1))
/ sqrt(2)``, so a 1 bit gives a negative component.

The bits come from the PRBS9 generator of polynomial x^9 + x^5 + 1. With a
9-bit state ``s``, each step outputs ``c = s[8] xor s[4]`` and then sets
``s = {s[7:0], c}``. The seeds are given below.

=========== ====== ========= ==============================================
Sequence    Seed   Symbols   Use
=========== ====== ========= ==============================================
Preamble    0x1FF  P         Symbols 0 to P-1 of one stream
Unique word 0x0A5  16        Postamble
Pilot       0x1C3  4         One pilot block
=========== ====== ========= ==============================================

Every preamble length takes the first P symbols of the same stream, so the
P = 32 preamble is the first 32 symbols of the P = 128 one. The bit streams are
given below in hex, four bits per digit with ``c_0`` as the most significant
bit of the first digit. Each digit therefore covers two symbols, in the order
I, Q of the first and then I, Q of the second.

============================== ==================================
Bits                           Hex
============================== ==================================
Preamble symbols 0 to 31       07BE2E64129DA3CF
Preamble symbols 32 to 63      9B15238DAB898880
Preamble symbols 64 to 95      42309CAB0DE9B914
Preamble symbols 96 to 127     2B4FD925BF26A660
Unique word symbols 0 to 15    7977039D
Pilot symbols 0 to 3           FE
============================== ==================================

A preamble of P symbols uses the first P / 32 rows of the preamble.

5.3 Pilots
----------

With pilots on, position ``j`` of the data region (counted from 0) is a pilot
when ``j mod 64`` is 60 or more, and it carries pilot symbol
``(j mod 64) - 60``. A final pilot block may be cut short by the postamble.
The number of pilot symbols is ``4 floor(D / 64) + max(0, (D mod 64) - 60)``,
and the number of data symbols is D less the pilot count. With pilots off every
position of the data region is a data symbol.

5.4 Constellations and bit mapping
----------------------------------

Each data symbol carries Qm bits, Qm being 1, 2, 3 and 4 for pi/2-BPSK, QPSK,
8PSK and 16APSK. The code blocks follow one another in the data symbols, block
0 first, and block ``r`` takes ``E_r / Qm`` data symbols (section 6.1). Let
``m_r`` be the number of data symbols taken by the blocks before block ``r``.
Data symbol ``m_r + i`` (counted over data symbols only) carries the bits
``f_(Qm i)`` to ``f_(Qm i + Qm - 1)`` of the interleaved sequence of block
``r`` (section 6.4), the first of them being ``b0``. Every block boundary
therefore falls on a symbol boundary. Pilots are skipped as in section 5.3, so
a pilot block can lie between the last symbol of one block and the first
symbol of the next. With C = 1 every data symbol belongs to block 0. Every
constellation has unit average energy.

pi/2-BPSK maps ``b0`` to ``(1 - 2 b0) exp(j pi/4)`` when the burst symbol index
``k`` is even and to ``(1 - 2 b0) exp(j 3pi/4)`` when it is odd. The index
``k`` counts from preamble symbol 0 through pilots, so the rotation does not
restart at the data region.

QPSK maps ``(b0, b1)`` to ``((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2)``.

8PSK places point ``m`` at angle ``m pi/4``. The label of point ``m`` is
``m xor (m >> 1)`` read as ``b0 b1 b2`` with ``b0`` the most significant bit.
The mapping is given below.

===== ===== ===== ===== ===== ===== ===== ===== =====
Label 000   001   011   010   110   111   101   100
===== ===== ===== ===== ===== ===== ===== ===== =====
Angle 0     45    90    135   180   225   270   315
===== ===== ===== ===== ===== ===== ===== ===== =====

16APSK has 4 points on an inner ring of radius r1 and 12 on an outer ring of
radius r2, with ``4 r1^2 + 12 r2^2 = 16``. The radii are taken from
``SH_APSK_RADII``, and software computes them from the ring ratio r2 / r1. For
the usual ratio of 2.85, r1 is 0.39709 (6506 in Q2.14) and r2 is 1.13171
(18542). Bits ``b0 b1`` name the quadrant and bits ``b2 b3`` the point within
it. The mapping is given below, with angles in degrees.

========= ======= =======
Label     Ring    Angle
========= ======= =======
0011      inner   45
0111      inner   135
1111      inner   225
1011      inner   315
0010      outer   15
0000      outer   45
0001      outer   75
0101      outer   105
0100      outer   135
0110      outer   165
1110      outer   195
1100      outer   225
1101      outer   255
1001      outer   285
1000      outer   315
1010      outer   345
========= ======= =======

5.5 Soft bits
-------------

A positive LLR means bit 0. Channel LLRs are 6-bit signed values saturated to
+-31. The values held in an LLR buffer are 8-bit signed values saturated to
+-127, and filler and known-bit positions hold +127. Channel LLRs are max-log
values scaled by the inverse of the estimated noise variance and by
``SH_LLR_SCALE``.

6 Code parameters
=================

6.1 Derivation
--------------

Coding follows 3GPP TS 38.212 "Multiplexing and channel coding", with CRC24A
on every payload. A payload that fits one code block is coded as one block
(C = 1). A longer payload is segmented into C code blocks of equal size, each
with a CRC24B of its own (section 6.6). pbd_plan derives every code parameter
from the descriptor as follows:

1. Qm is 1, 2, 3 or 4 for pi/2-BPSK, QPSK, 8PSK and 16APSK, S is the number of
   data symbols (section 5.3), and G = Qm S is the number of coded bits of the
   burst.
2. B = A + 24. The CRC is CRC24A of section 5.1 (generator 0x864CFB,
   register starting at zero, no inversion) over the A payload bits. The
   instance uses CRC24A at every A, unlike the transport-block rule.
3. Base graph 2 is used if A <= 292 or 100 A <= 67 G, and base graph 1
   otherwise. This is the selection rule of sections 6.2.2 and 7.2.2 with
   R = A / G, except that base graph 2 is kept up to rate 0.67 whatever A is,
   so that the heaviest decode stays at base graph 2 with 42 layers.
4. The largest code block Kcb is 2,816 for base graph 1 and 1,280 for base
   graph 2, the largest K of lifting sizes up to 128.
5. If B <= Kcb, then C = 1 and K' = B. Otherwise C = ceil(B / (Kcb - 24)),
   K' = ceil((B + 24 C) / C), and block 0 holds C K' - B - 24 C known bits
   (0 to C - 1). With C = 1 there are no known bits and no CRC24B.
6. Kb follows section 5.2.2. For base graph 1 Kb is 22. For base graph 2 Kb is
   10 if B > 640, 9 if B > 560, 8 if B > 192, and 6 otherwise, so it is 10
   whenever C > 1.
7. Zc is the smallest lifting size Z of Table 5.3.2-1 of section 5.3.2 with
   Kb Z >= K', taken from the sizes up to 128 in section 6.2. Its set index
   iLS selects the shift values.
8. K is 22 Zc for base graph 1 and 10 Zc for base graph 2, and the filler
   count is F = K - K'.
9. N is 66 Zc for base graph 1 and 50 Zc for base graph 2. There is no limited
   buffer, so Ncb = N, and k0 = 0 because only redundancy version 0 is
   supported.
10. Block ``r`` (0 to C - 1) gets E_r coded bits. E_r is Qm floor(S / C) for
    r < C - (S mod C) and Qm floor(S / C) + Qm for the other blocks, as in
    section 5.4.2.1 for one layer. The first blocks thus take the smaller
    share, E_0 is the smallest E_r, and with C = 1, E_0 = G.

The base graph, Kb, Zc, K, F and N are the same for every block of a burst.
Because K' never exceeds Kcb, Zc never exceeds 128.

6.2 Lifting sizes
-----------------

The lifting sizes of TS 38.212 Table 5.3.2-1 up to 128 are listed below by set
index.

===== ===================================
iLS   Lifting sizes
===== ===================================
0     2, 4, 8, 16, 32, 64, 128
1     3, 6, 12, 24, 48, 96
2     5, 10, 20, 40, 80
3     7, 14, 28, 56, 112
4     9, 18, 36, 72
5     11, 22, 44, 88
6     13, 26, 52, 104
7     15, 30, 60, 120
===== ===================================

6.3 Layers
----------

The decoder runs only the layers whose parity columns carry transmitted bits,
and never fewer than the four core layers. The number of base-graph columns
that hold a transmitted bit is ``cols = 2 + ceil(min(Emax + F, N) / Zc)``,
because columns 0 and 1 are punctured. Emax is the largest E_r of the burst,
and the layer count is computed once per burst, so every code block of a
burst runs the same layers. The layer count is ``max(4, cols - 22)``, at most
46, for base graph 1, and ``max(4, cols - 10)``, at most 42, for base graph 2.
Under the rules of section 6.1 base graph 1 is used only above rate 0.67, so a
base-graph-1 code has at most 35 columns and its decode needs at most 13
layers, and the heaviest supported decode is base graph 2 with all 42 layers.

6.4 Rate matching and bit interleaving
--------------------------------------

Rate matching and interleaving apply to each code block on its own, with the
block's E_r as the E of sections 5.4.2.1 and 5.4.2.2. The code word ``d`` of a
block is its LDPC code word ``c`` of section 5.3.2 from column 2 on, so its
first 2 Zc systematic bits are punctured, and it holds F filler bits at
positions K' - 2 Zc to K - 2 Zc - 1. Bit selection follows section 5.4.2.1 with k0 = 0 and Ncb = N.
The sequence ``e_0`` to ``e_(E_r-1)`` takes ``d_(j mod Ncb)`` for j = 0, 1, 2
and so on, skipping filler positions, so bits repeat when E_r exceeds N - F.

Bit interleaving follows section 5.4.2.2. With ``E_r / Qm`` symbols,
``f_(i Qm + t) = e_(t E_r / Qm + i)`` for symbol ``i`` and bit ``t`` of that
symbol. Section 5.4 places the symbols of the blocks in the burst.

On reception, every position of the code word ``c`` of a block starts at zero,
and filler positions and the known bits of block 0 start at +127. The LLRs of
repeated bits are added to the same position, saturating to +-127 after each
addition.

6.5 Acceptance checks
---------------------

Every fetched descriptor is checked in the order below, and the first failure
gives the reject reason:

1. FETCH, when either beat of the descriptor returned an error response.
2. PARITY, when the XOR of its 128 bits is 1.
3. UNSUPPORTED, when any of these holds:

   * N < 64 or N > 4,096
   * rv is not 0, or rsvd0 or rsvd1 is not 0
   * A = 0
   * ceil(A / 8) is larger than the payload slot size in bytes (section 3.3)
   * the data region holds no data symbol
   * K' + 2 Zc > E_0, E_0 being the smallest E_r (rate check below)
   * the code has more than 52 transmitted columns (``cols`` of section 6.3),
     which an LLR buffer of 52 rows cannot hold.

   The rate check caps the effective code rate (K' + 2 Zc) / E_0 at 1. This
   rate counts the 2 Zc punctured bits of columns 0 and 1 with the K'
   information bits, and it is evaluated as the integer comparison
   K' + 2 Zc <= E_0, which an entry must meet to pass. At the cap, block 0
   carries every bit of the four core parity columns, which the core layers
   need to recover the punctured columns. A block with fewer bits leaves part
   of that parity unsent. How much of it a block can lack and still decode
   from noiseless LLRs depends on the lifting size, and the smallest codes
   fail well above K' = E_0. The highest accepted K' / E_0
   is 11/12, for a base-graph-1 block with K' = 22 Zc and E_0 = 24 Zc.

   The segmentation of section 6.1 keeps K' within Kcb, so no entry is
   refused for its lifting size. Base graph 2 has 52 columns in all, and a
   base-graph-1 code has at most 35 (section 6.3), so the column check
   refuses no entry that passes the checks above it.

   Under these checks C is at most 9 and block 0 holds at most 8 known bits.
   A burst carries at most 16,192 coded bits, and base graph 2 above A = 292
   needs 100 A <= 67 G, which limits A to 10,848 and C to
   ceil(10,872 / 1,256) = 9. Base graph 1 gives at most C = 6.

4. LATE, when ``(W - window start) mod 2^48`` is greater than 14,336 and less
   than 2^47, W being the write counter. 14,336 is the buffer size of 16,384
   samples less a margin of 2,048. W is taken when pbd_plan checks the entry,
   which is after its fetch, the checks of the entries before it and any hold
   of section 3.4. Before the first sample after reset no entry is late.
5. OVERLAP, when ``(start - previous end) mod 2^48 >= 2^47``. The previous end
   is the slot end of the last accepted entry. It is forgotten once the write
   counter is more than 16,384 samples past it, and after a reset. A flush
   keeps it, because accepted entries can still wait in the slot queue.
   While no previous end is held, no entry overlaps.

An entry that starts exactly at the previous end is accepted. Accepted entries
therefore start in increasing order, and ring order is slot order for them.

6.6 Code blocks
---------------

The payload bits ``a_0`` to ``a_(A-1)`` followed by the 24 bits of CRC24A form
the sequence ``u_0`` to ``u_(B-1)``. With C = 1 the information bits of the
one block are ``c_k = u_k`` for k = 0 to K' - 1, and the decoder checks
CRC24A on them.

With C > 1 the sequence is cut into C parts in order, and each block carries
its part followed by a CRC24B of its own. With n = K' - 24 and q known bits,
the information bits ``c_0`` to ``c_(K'-1)`` of block ``r`` hold the values
below.

=========== ========================== =========================================
Block       Bits                       Value
=========== ========================== =========================================
0           ``c_0`` to ``c_(q-1)``     0 (known bits)
0           ``c_q`` to ``c_(n-1)``     ``u_0`` to ``u_(n-q-1)``
1 to C - 1  ``c_0`` to ``c_(n-1)``     ``u_(r n - q)`` to ``u_(r n + n - q - 1)``
0 to C - 1  ``c_n`` to ``c_(K'-1)``    CRC24B of ``c_0`` to ``c_(n-1)``
=========== ========================== =========================================

CRC24B follows section 5.1 with the generator D^24 + D^23 + D^6 + D^5 + D + 1
(0x800063), the register starting at zero and no inversion, and it covers the
known bits of block 0. Positions K' to K - 1 of every block hold the F filler
bits. When C > 1, Zc is at least 72, so the known bits lie in the punctured
columns 0 and 1 and are never transmitted. The receiver sets them to +127
like fillers (section 6.4).

A block passes when its hard decisions satisfy every parity check and its own
CRC. The payload is ``u_0`` to ``u_(A-1)`` taken back from the blocks, and with
C > 1 it must also pass CRC24A together with ``u_A`` to ``u_(B-1)`` (section
4.4).

6.7 Examples
------------

The bursts below serve as worked examples of sections 6.1 and 6.6. S counts
the data symbols of section 5.3.

======= ======= ====== ==== ====== ====== ======
A       Burst   N      P    Pilots S      G
======= ======= ====== ==== ====== ====== ======
1,257   QPSK    1,201  64   off    1,121  2,242
1,368   8PSK    801    32   on     709    2,127
2,489   16APSK  1,234  64   on     1,082  4,328
4,000   16APSK  1,500  64   off    1,420  5,680
10,840  16APSK  4,096  32   off    4,048  16,192
1,000   QPSK    1,000  64   on     864    1,728
======= ======= ====== ==== ====== ====== ======

Their code parameters are listed below.

======= ====== == = ===== ===== == === == ====== ===================================
A       B      BG C K'    Known Kb Zc  F  Layers E_r
======= ====== == = ===== ===== == === == ====== ===================================
1,257   1,281  2  2 665   1     10 72  55 9      1,120 and 1,122
1,368   1,392  2  2 720   0     10 72  0  7      1,062 and 1,065
2,489   2,513  2  3 862   1     10 88  18 9      1,440, then 1,444 twice
4,000   4,024  1  2 2,036 0     22 96  76 11     2,840 twice
10,840  10,864 2  9 1,232 8     10 128 48 7      1,796 twice, then 1,800 seven times
1,000   1,024  2  1 1,024 0     10 104 16 9      1,728
======= ====== == = ===== ===== == === == ====== ===================================

In the third burst block 1 begins at data symbol 360, which is position 384 of
the data region, directly after a pilot block, and block 2 begins at data
symbol 721 (position 769). The fifth burst needs a payload slot of 2,048 bytes.

7 Slot processing
=================

7.1 Order
---------

Accepted slots wait in a 16-entry slot queue. A slot leaves the queue once the
write counter has reached its window start, that is once
``(W - window start) mod 2^48 < 2^47``. Each stage then handles the slots in
queue order, and none reorders, drops or duplicates them. A slot that a stage
need not process (rejected, not detected, dropped or flushed) is passed on
without data, so every descriptor reaches pbd_out and yields exactly one
report, with ``ring_index`` equal to its position among all reports.

7.2 Detection
-------------

Detection starts once the whole search window has been written. Let ``y(n)``
be the matched-filter output centred on counter ``n`` and ``p_k`` preamble
symbol ``k``. ``y(n)`` is the filter output at the input scale, with I and Q
each rounded half up to an integer and saturated to 14 bits. For hypothesis
``h`` the preamble is correlated in M = P / 8 segments of 8 symbols:

* ``S_m(h) = sum over k = 8m .. 8m+7 of y(start + 2k + h) conj(p_k)``
* ``C(h) = sum over m = 1 .. M-1 of S_m(h) conj(S_(m-1)(h))``
* ``G(h) = sum over k = 0 .. P-1 of |y(start + 2k + h)|^2``
* ``L(h) = |C(h)| / (8 G(h))``, which is (M - 1) / M for a noiseless burst.

The peak is the largest L(h), and the second peak the largest L(h) over the
hypotheses at least two symbols (4 steps) from the peak. The threshold and
collision comparisons are made by multiplication. The reported ``peak`` and
``second`` are within about 2^-12 of the quotients of the definition. A slot
is NOT_DETECTED when the peak is below ``SH_DET_THR`` of its preamble length,
or when C or G is zero at the peak (a muted carrier). On a contention slot, a
collision is decided when the second peak is at or above the same threshold
and at least ``SH_COLL_RATIO`` times the peak. The strongest burst of a collision is still demodulated. The
coarse frequency is taken from the phase of C at the peak.

``collision`` is never set outside a contention slot. A contention slot with
one burst is decoded like any other slot with ``collision`` clear, and an empty
one is NOT_DETECTED with ``collision`` clear.

7.3 Demodulation and decoding
-----------------------------

Detected slots are demodulated at the detected timing. ``uw_errors`` counts the
unique-word symbols whose hard decision differs from the sent symbol.

The decoder is a layered normalized min-sum decoder. It decodes the code
blocks of a slot one at a time in block order, and runs at most
``SH_DEC_CTRL`` iterations on each. With early stop on, it stops a block after
the first iteration whose hard decisions satisfy every parity check. The
syndrome result of a block describes its final hard decisions exactly, and
the block's own CRC (section 6.6) is checked on their first K' bits. The
report combines the results of the blocks as section 4.4 states.

7.4 LLR buffer ownership
------------------------

The two LLR buffers are each owned either by rate recovery or by the decoder,
never both. Rate recovery fills one buffer per code block. A buffer passes to
the decoder with its block when rate recovery has completed the last write of
that block, and rate recovery then takes the other buffer for the next block
of the slot or for the next slot. While the decoder holds that buffer, rate
recovery waits, and the stall backs up through the demodulator to the sample
buffer, where the overflow rule of section 9.2 applies.

A buffer passes back when the decoder has handed the block's hard decisions
to pbd_out, when the decoder gives up a block of a dropped or flushed slot,
or when rate recovery takes the last beat of a slot dropped while it held the
buffer. When a slot is dropped, its blocks that wait for the decoder are
given up without a decode, and a block of that slot being decoded is
abandoned at its next layer. A flush returns both buffers to rate recovery
at once (section 9.3). An access by the non-owner is blocked.

8 Requests that meet
====================

The outcome where two requests meet on one address or resource is given below.
Where the order is free, either order gives a correct result and software must
not depend on it.

=============================== ==============================================
Case                            Outcome
=============================== ==============================================
Doorbell against a fetch        The order is free. A fetch uses
                                ``DESC_PROD`` as sampled when it is issued,
                                and descriptors posted later go to a later
                                fetch. No descriptor is fetched twice or
                                skipped. Descriptors must be in memory before
                                the doorbell write.
Consumer-index write against    The order is free. pbd_out tests for room
a report write                  before it starts each slot, and room freed by
                                a ``RPT_CONS`` write is seen from the next
                                cycle. An entry is never written while full.
``COMMIT`` against the first    The superframe change uses the pending state
descriptor of a superframe      as it stood before the write. A commit that
                                comes later applies at the next change whose
                                number equals or has passed it.
Shadow write while a set is     Refused with SLVERR, shadow unchanged.
pending
Register write against the      Cannot meet. The copy reads the pending
bank copy                       shadow set, which is locked while pending, or
                                the bank in use, which no write reaches.
                                Static registers change only while disabled.
Register read and write in one  The order is free.
cycle on one address
Interrupt event against a W1C   The event wins and the bit stays set. At
clear of the same bit           the ports, the report bit stays set when the
                                write response of the report that sets it
                                comes less than two cycles before the last
                                handshake of the clear, or after it.
Flush against an AXI burst in   Every burst that has started completes. The
progress                        remaining beats of an interrupted payload
                                burst carry no strobes. Descriptor reads
                                complete and their entries stay queued.
Flush write while a flush is    Ignored, the running flush continues.
active, or a watchdog during a
flush
Scrub against a functional      The functional write wins. The scrub write-back
write to the same word          is skipped if a functional write hit the word
                                since the scrub read.
Overflow drop against reads in  The slot's reads are cancelled and end with an
flight                          in-band end marker. Requesters discard every
                                sample not tagged with their open request, so
                                no sample of the dropped slot reaches another.
                                Later slots are unaffected.
Overflow against a gap or        The order is free. The slot is dropped
skipped counter of the same     once, with reason GAP or OVERFLOW.
slot
Two cursors on one LLR row      Both contributions are added. A row update
                                that is still in flight is forwarded to the
                                next read-modify-write of that row. The order
                                of the additions is free. A position that
                                receives at most four channel LLRs holds the
                                exact sum, and beyond four the saturated value
                                can depend on the order.
Superframe change while the     pbd_plan holds the descriptor until the older
target bank is in use           slots retire.
Drop or flush against the code  The blocks that wait for the decoder are
blocks of one slot              given up, and a block being decoded is
                                abandoned at its next layer. Blocks decoded
                                before can still be written to the payload
                                slot, and blocks given up or abandoned are
                                not (section 4.6). The slot gets one report,
                                DROPPED or FLUSHED.
=============================== ==============================================

9 Errors, flush and reset
=========================

9.1 Error outcomes
------------------

Each error case produces exactly one report, with the outcome below.

================================= ============================================
Case                              Outcome
================================= ============================================
Descriptor fetch error response   REJECTED, FETCH
Descriptor parity error           REJECTED, PARITY
Unsupported entry (6.5)           REJECTED, UNSUPPORTED
Late entry (6.5)                  REJECTED, LATE
Entry starts before the previous  REJECTED, OVERLAP
accepted entry ends (6.5)
Previous accepted entry ended     No overlap check, entry accepted if
more than 16,384 samples before   otherwise good
the write counter
Sample counter gap or skipped     DROPPED, GAP
counter read by the slot (2.2)
Overflow (9.2)                    DROPPED, OVERFLOW
Peak below threshold              NOT_DETECTED, no payload, ``esn0_valid`` 0
Zero metric or zero window energy NOT_DETECTED, no payload, ``esn0_valid`` 0
(muted carrier)
Every channel LLR of the slot is  BAD, payload written, never GOOD
zero
Two peaks above threshold on a    ``collision`` set, strongest burst
contention slot                   decoded, outcome from the decode
Decode failure of one or more     BAD, payload written, ``cb_failed``
code blocks                       counts the failed blocks
CRC recheck in pbd_out fails      BAD, payload written
AXI write error response          ``axi_error`` set in the report of that
                                  slot, counted, ``IRQ_STATUS.error`` set,
                                  entry still handed over
Report ring full                  pbd_out waits, and the stall backs up
                                  towards the sample buffer
Double-bit memory error           Slot flagged ``ecc_uncorrectable``, outcome
                                  from the decode (9.5)
Watchdog on pbd_detect to         Flush (9.3), counted,
pbd_ldpc                          ``IRQ_STATUS.watchdog`` set
Watchdog on pbd_out               Counted and ``IRQ_STATUS.watchdog`` set
                                  only
================================= ============================================

A slot dropped or flushed after rate recovery has taken an LLR buffer releases
that buffer when its last beat reaches rate recovery. The buffers of its
blocks that the decoder holds are released as section 7.4 states.

9.2 Overflow
------------

The protect pointer is the window start of the oldest accepted slot whose
second-pass reads are not complete, whether it is queued or in the front end.
The sample written at counter ``n`` overwrites counter ``n - 16384``. When the
next write would overwrite a sample at or after the protect pointer, the
oldest slot is dropped whole wherever it is, its reads are cancelled, and the
pointer moves to the next slot. The drop can come up to two samples before
that write, never after it. Sample writes never stall.

9.3 Flush
---------

A flush is started by writing 1 to ``CTRL.flush`` or by a watchdog on a stage
from pbd_detect to pbd_ldpc. While the flush is active, each stage from
pbd_detect to pbd_ldpc abandons its current slot, discards its slot data, and
marks as flushed every slot it holds or receives. A slot that already carries
a reject, drop or not-detected reason keeps that reason. Both LLR buffers return to
rate recovery in one cycle, and in that cycle every slot's buffer reference is
cleared, so no buffer is released twice. Outstanding sample reads are
cancelled, and pbd_ingest keeps writing samples.

A slot stays in the slot queue until its search window begins, so a flush
never discards a slot whose window has not begun. Queued slots whose window
began at least 24 cycles before the flush ends are reported as FLUSHED, and a
slot whose window begins later is either FLUSHED or processed normally.
Processing restarts with the next queued slot whose window has not begun.

pbd_out is not flushed. It completes every AXI burst it has started and writes
a report for every flushed slot as ring space allows, because the report of an
accepted entry is never discarded.

Within 32,000 cycles of the flush start, twice the longest decode, the
instance is idle. No stage is then processing, both buffers belong to rate
recovery, and every remaining slot is a finished or flushed slot waiting for
pbd_out. The flush then ends, ``CTRL.flush`` and ``STATUS.flush_active`` read
0, and ``IRQ_STATUS.flush_done`` is set. The slots that wait for pbd_out keep
``STATUS.idle`` at 0 until pbd_out has taken them, so a flush can end while
pbd_out is held and ``STATUS.idle`` still reads 0.

9.4 Watchdogs
-------------

Each stage has a watchdog whose limit is ``WDOG_LIMIT`` of that stage. The
watchdog expires when the stage has held a slot for that many cycles without
progress. A watchdog on pbd_out can only be reported, because AXI gives no way
to abandon a transaction.

A stage makes progress in every cycle in which it takes a sample, symbol,
beat or slot, completes an AXI handshake or offers an output. pbd_detect also
makes progress with every step of its search. Within a decode, pbd_ldpc makes
progress only at the end of every layer and syndrome pass and with every row
of hard decisions that it passes on. Computation between these events, such
as the estimation in pbd_estim, is not progress.

A stage makes no progress while it waits for an AXI handshake or response, or
for its own memories. A stage that waits for samples of its open read that
have not yet been written makes progress with every sample written, so the
wait for the unique word at the end of a long burst is not a stall at any
symbol rate. While the sample stream is held, such a stage makes no progress.
A stage whose output waits for the next stage, and pbd_out while it waits for
ring room, is not stalled, because the stage that stopped is further down or
is software. A watchdog expires at most once per stall, and its count restarts
with the next progress. The suggested limit for every stage is 131,072 cycles,
which is about twice the longest wait for a search window at 0.25 Msym/s and
holds at every supported symbol rate.

9.5 Memory errors and scrub
---------------------------

The sample buffer, the two LLR buffers and the three decoder memories (check
memory, shift table and Q buffer) carry SECDED with at most 64 data bits per
code word. A single-bit error is corrected on read and counted, and the slot
that the read serves is flagged ``ecc_corrected``. A double-bit error has the
effect below, and in every case the slot is flagged ``ecc_uncorrectable`` and
counted, and ``IRQ_STATUS.error`` is set. An error in a decoder memory belongs
to the slot whose decode reads the word.

====================== ======================================================
Memory                 Effect of a double-bit error
====================== ======================================================
Sample buffer          The sample reads as zero
LLR buffer             The lanes of that code word read as zero, and the
                       owner's next write of the row stores them with valid
                       check bits. The decoder rebuilds the lost values from
                       check messages (9.5.1).
Check memory           The affected check messages read as zero
Shift table            The shift of that edge reads as zero at every read
                       until the table is written again at the setup of the
                       next decode, which clears the error
Q buffer               The Q values and hard decisions of the lanes in that
                       code word read as zero in the layer update that reads
                       them
====================== ======================================================

The decode runs on to its normal end. A flagged slot is good only if syndrome
and CRC both pass, as for any slot, so a slot with an uncorrectable error in
an LLR buffer or a decoder memory is reported GOOD or BAD unless a flush
abandons it. A single-bit error in the
shift table, like one in the check memory, stays in the word until the word
is written again or scrubbed, so every read of it until then is counted.

While ``SCRUB_INTERVAL`` is not zero, each SECDED RAM scrubs its next word
every ``SCRUB_INTERVAL`` cycles, in address order. A scrub reads the word and
writes the corrected word back if it held a single-bit error. The suggested
interval is 256 cycles. A scrub read or write-back never takes the cycle of a
functional access to the same word, and a write-back is cancelled when a
functional write reaches the word after the scrub read.

9.5.1 Uncorrectable LLR words in a decode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A code word of an LLR buffer row holds 8 lanes. The values of those lanes are
erased when a decode read finds the word uncorrectable, and the decoder
rebuilds them from check messages alone, as for bits the channel never
delivered. At that read, each erased value is replaced by the previous check
message of the layer being decoded to that bit, which is zero in the first
iteration. In the layers that follow, up to but not including the next
decode of the same layer, the decoder adds the new check messages of the
erased bits without subtracting their previous ones. The rebuilt value is
then the sum of the bit's check messages. Every later read of the row is
clean, because the decoder writes the row back after each layer.

The decoder rebuilds one row at a time. An uncorrectable word found in another
row while a row is being rebuilt, or in the same row at another layer, has
its values replaced by the layer's previous messages at that read only. A
read of the final syndrome pass or of the payload collection that finds an
uncorrectable word uses hard decisions of 0 for its lanes. With early stop
on, the hard decisions of an iteration are checked as the next iteration
first reads each row, and such a first read that finds an uncorrectable word
also uses hard decisions of 0, in that check and, if the block stops there,
in its payload. The outcome then follows syndrome and CRC (section 4.4).

9.5.2 Error counting
~~~~~~~~~~~~~~~~~~~~

The instance has eight SECDED RAMs, and each makes at most one read access
per cycle, functional or scrub. They are listed below with the code words
that one read access covers.

==================== ========== ================
RAM                  Unit       Code words read
==================== ========== ================
Sample buffer bank 0 pbd_ingest 1
Sample buffer bank 1 pbd_ingest 1
LLR buffer 0         pbd_rrec   16
LLR buffer 1         pbd_rrec   16
Check signs          pbd_ldpc   2
Check records        pbd_ldpc   32
Shift table          pbd_ldpc   1
Q buffer             pbd_ldpc   18
==================== ========== ================

Counter 10 counts the read accesses that find at least one single-bit error,
and counter 11 those that find at least one double-bit error. Scrub reads are
included, and an error found by a scrub read is counted but flags no slot. A
word read twice before it is rewritten counts twice. A read access that
covers several code words adds at most one to each counter, so an access
that finds a single-bit error in one word and a double-bit error in another
adds one to both. Accesses of different RAMs are counted separately, also
when two RAMs of one unit find errors in the same cycle, so one cycle adds
up to eight to each counter. The two counters wrap through zero like every
statistics counter and do not saturate. A count is visible to a register
read that starts eight cycles or more after the access that found the error.

9.6 Reset
---------

The instance has one reset domain. The peers on ``m_axi`` and ``s_axil`` must
be reset together with the instance, as AXI requires. To restart one instance
while the interconnect keeps running, software uses a flush.

While ``rst_ni`` is low, ``irq_o`` and every valid and ready output are low,
and the other outputs are not defined. After ``rst_ni`` rises:

* a register access may be presented from the first cycle after the release
  and is accepted, with ``s_axil_awready_o``, ``s_axil_wready_o`` and
  ``s_axil_arready_o`` rising within four cycles of the release
* every SECDED RAM clears itself with valid check bits, and until every clear
  has finished ``STATUS.init_done`` is 0, ``s_axis_tready_o`` is low and no
  valid is driven on ``m_axi``
* every register holds its reset value, and the ring indices ``DESC_PROD``,
  ``DESC_CONS``, ``RPT_PROD`` and ``RPT_CONS`` are zero.

A reset in mid-traffic loses every slot context, queued, in flight or waiting
for its report, and the whole sample buffer contents. Descriptors fetched
before the reset get no report. AXI transactions in flight are abandoned,
which is why the peers are reset too. After a reset, software must:

1. rewrite the static registers, including the ring bases and sizes and the
   matched-filter coefficients
2. restart its own ring indices at zero
3. write a shadow set and commit it
4. post descriptors with ``DESC_PROD`` and set ``CTRL.enable``.

10 References
=============

* 3GPP TS 38.212, "Multiplexing and channel coding", sections 5.1, 5.2.2,
  5.3.2, 5.4.2.1, 5.4.2.2, 6.2.2 and 7.2.2.
* Arm, "AMBA AXI and ACE Protocol Specification" (AXI4 and AXI4-Lite).
* Arm, "AMBA 4 AXI4-Stream Protocol Specification".
