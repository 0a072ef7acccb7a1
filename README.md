# Pawcatuck-BDM

Pawcatuck-BDM is a SystemVerilog burst demodulator and LDPC decoder for the
return link of an MF-TDMA satellite system. One instance serves one carrier of
0.25 to 8 Msym/s on one 96 MHz clock, and the reference flow targets IHP
SG13G2. The instance takes samples at two samples per symbol, fetches a plan of
slot descriptors from memory, and writes a 256-bit report for every descriptor
and a payload for every decoded burst into rings in memory.

## Block diagram

```
                +------------------------------- pbd_top -------------------------------+
s_axis -------> | pbd_ingest ---> pbd_mf ---> pbd_detect ---> pbd_estim                 |
                | (sample buffer)     <--- tagged read requests ---+    |               |
                |                                                       v               |
m_axi AR/R <--> | pbd_plan (slot contexts in ring order)            pbd_track           |
                |                                                       |               |
s_axil <------> | pbd_ctrl (registers, shadow banks, watchdogs,     pbd_demap           |
irq_o <-------- |           flush, scrub, interrupt)                    |               |
                |                                                   pbd_rrec            |
                |                                                       |               |
                |                                            pbd_llr_store (2 buffers)  |
                |                                                       |               |
m_axi AW/W/B <- | pbd_out <-------------------------------------- pbd_ldpc              |
                +-----------------------------------------------------------------------+
```

## Features

- AXI4-Stream sample input with 12-bit I and Q and a 48-bit sample counter,
  into a SECDED circular buffer of 16,384 samples.
- Descriptor fetch by an AXI4 read manager, with parity, support, lateness and
  order checks and a 16-entry slot queue.
- Root-raised-cosine matched filter with four register coefficient sets
  (roll-off 0.05, 0.1, 0.2 and 0.35).
- Preamble search over plus or minus 8 symbols by segmented differential
  correlation, tolerant of carrier offsets up to 2% of the symbol rate, with
  collision detection on contention slots.
- Data-aided feedforward timing, frequency and phase estimation, a Farrow
  interpolator, pilot-aided and decision-directed phase tracking, and Es/N0
  reported for every demodulated burst.
- pi/2-BPSK, QPSK, 8PSK and 16APSK with max-log LLRs.
- 5G NR LDPC base graphs 1 and 2 at lifting sizes up to 128, circular-buffer
  rate matching and CRC24A as in 3GPP TS 38.212, decoded by a 128-lane layered
  normalized min-sum decoder with 1 to 32 iterations and early stop.
- Payload and report rings written by an AXI4 write manager, one interrupt with
  coalescing, and statistics counters.
- Register sets shadowed at superframe boundaries, per-stage watchdogs,
  instance flush, SECDED on every large RAM with background scrub.

## Measured results

The results are to be filled from `make test`.

| Target                 | Requirement                                      | Result                        |
|------------------------|--------------------------------------------------|-------------------------------|
| Implementation loss    | within 0.4 dB of the floating-point receiver     | to be filled from `make test` |
| Detection              | at most 1% missed, at most 2 false alarms        | to be filled from `make test` |
| Throughput             | no burst dropped for lack of decoder time        | to be filled from `make test` |
| Es/N0 accuracy         | bias within 0.5 dB from 0 to 15 dB               | to be filled from `make test` |

## Build and test

| Command     | Action                                                      |
|-------------|-------------------------------------------------------------|
| `make lint` | Verilator -Wall and slang on the shipped builds             |
| `make test` | unit and top-level tests in Verilator                       |
| `make elab` | Yosys elaboration with latch, loop and driver checks        |

CI runs `make lint test elab`. Build output goes to `build/`.

The tools are Verilator, slang, Yosys and Python 3. The test generator uses
py3gpp 0.6.0 and NumPy for bursts, LDPC encodings, rate matching and CRCs.

## Repository layout

| Folder | Contents                                                           |
|--------|--------------------------------------------------------------------|
| `rtl/` | RTL, one folder per unit, common blocks and package, `.f` lists    |
| `dv/`  | testbenches, models, test generator and test scripts               |
| `doc/` | interface specification, design, verification plan, design review, known issues |
| `syn/` | lint, elaboration and synthesis scripts                            |
| `sw/`  | register header `pbd_regs.h`                                       |

The interface seen by software and by the testbench is specified in the
Pawcatuck-BDM Interface Specification (`doc/interface.rst`). Open issues and
features not yet built are listed in Pawcatuck-BDM Known Issues.
