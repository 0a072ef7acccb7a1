# ============================================================================
# pbd_scenarios_bounds.py : measurement bounds and early stop at high Es/N0
# ============================================================================

import os
import sys
from types import SimpleNamespace

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode

from pbd_gen import (MOD_16APSK, MOD_8PSK, MOD_PI2BPSK, MOD_QPSK, QM, ROLLOFFS, UW_LEN, Slot, code_params,
                     interleave, ldpc_encode, rate_match)

GUARD        = 64
PPM          = 1.0e-6
QUIET_ESN0   = 60.0
BURST_LEVEL  = 512.0       # 256 LSB RMS per component
ESN0_RANGE   = (25.0, 33.0)
TAU_MAX      = 7.9
FOFF_MAX     = 0.02
DRIFT_MAX    = 50.0
RATE_RANGE   = (0.3, 0.6)
A_MAX        = 4000
SET_GAP      = 3000

# Refinement rule of the postamble: gate on the preamble estimate, held at
# GATE_CAP, at GATE D^2 / P^3, and the bound counts the postamble from
# BOUND D^2 / P^3
GATE         = 48.0
BOUND        = 192.0
GATE_CAP     = 100.0

# lowest gate threshold of the random freq bursts
GATE_LOW_DB  = 15.5


def place(slots, first):
    position = first
    for slot in slots:
        slot.rel_start = position
        position += 2 * (slot.nsym + GUARD)
    return position


def burst(nsym, modulation, pre, pilots, a_bits, esn0_db, tau, foff, ppm, mf_sel):
    slot = Slot(0, nsym, modulation, pre, pilots, a_bits, superframe=mf_sel + 1, group=mf_sel + 1,
                esn0_db=esn0_db, tau=tau, foff=foff, drift=ppm * PPM, mf_sel=mf_sel)
    if not code_params(slot)["supported"]:
        raise RuntimeError("N {} A {}: code not supported".format(nsym, a_bits))
    return slot


def random_code(rng, nsym, modulation, pre, pilots):
    for _ in range(50):
        probe = Slot(0, nsym, modulation, pre, pilots, 0)
        bits = code_params(probe)["g"]
        a_bits = min(A_MAX, int(rng.uniform(*RATE_RANGE) * bits) - 24)
        if a_bits > 0 and code_params(Slot(0, nsym, modulation, pre, pilots, a_bits))["supported"]:
            return a_bits
    raise RuntimeError("no supported code for N {} P {}".format(nsym, 32 * (pre + 1)))


def random_burst(rng, nsym, pre, esn0_db, mf_sel):
    modulation = int(rng.integers(0, 4))
    pilots = int(rng.integers(0, 2))
    a_bits = random_code(rng, nsym, modulation, pre, pilots)
    return burst(nsym, modulation, pre, pilots, a_bits, esn0_db, float(rng.uniform(-TAU_MAX, TAU_MAX)),
                 float(rng.uniform(-FOFF_MAX, FOFF_MAX)), float(rng.uniform(-DRIFT_MAX, DRIFT_MAX)), mf_sel)


# Set s runs in superframe s + 1, in the order given, by default set 0
# (roll-off 0.05) and then set 1 (roll-off 0.1)
def by_set(directed, drawn, sets=(0, 1)):
    slots = []
    position = 1000
    for mf_sel in sets:
        group = [slot for slot in directed + drawn if slot.mf_sel == mf_sel]
        position = place(group, position) + SET_GAP
        slots += group
    for tag, slot in enumerate(slots):
        slot.user_tag = tag
    return dict(slots=slots, segments=[(0, 6)], floor_esn0_db=QUIET_ESN0, level=BURST_LEVEL)


# ----------------------------------------------------------------------------
# Postamble refinement of freq
# ----------------------------------------------------------------------------

FREQ_CASES = ((572, MOD_8PSK, 1, 1, 624, 26.6, 7.182, 0.01716, -16.0, 0),
              (257, MOD_16APSK, 3, 1, 122, 32.5, -1.773, 0.01351, 0.0, 1))
FREQ_DRAWS = 12


# Random bursts where the bound of freq counts the postamble and the gate
# threshold lies between GATE_LOW_DB and both 20 dB and 6 dB below the burst.
# The preamble is 32 or 64 symbols long, where the preamble estimate alone
# has a deviation of one to several steps and misses the bound most often.
def gate_burst(rng, mf_sel):
    esn0_db = float(rng.uniform(*ESN0_RANGE))
    rho = 10 ** (esn0_db / 10.0)
    pre = int(rng.integers(0, 2))
    cube = (32.0 * (pre + 1)) ** 3
    low = np.sqrt(cube * 10 ** (GATE_LOW_DB / 10.0) / GATE)
    high = np.sqrt(cube * min(rho / BOUND, GATE_CAP / GATE))
    distance = float(rng.uniform(low, high))
    nsym = int(np.floor(distance + 16.0 * (pre + 1) + 8.0))
    return random_burst(rng, nsym, pre, esn0_db, mf_sel)


def freq_gate(rng):
    directed = [burst(*case) for case in FREQ_CASES]
    drawn = [gate_burst(rng, n % 2) for n in range(FREQ_DRAWS)]
    return by_set(directed, drawn)


# ----------------------------------------------------------------------------
# Postamble refinement at P = 96
# ----------------------------------------------------------------------------

# The first case has its threshold at 19.5 dB, the second at 19.996 dB
# (48 D^2 / P^3 of 99.9) and the third at 19.96 dB on set 2
P96_CASES     = ((1338, MOD_8PSK, 2, 1, 1081, 26.8, -5.217, 0.01998, -42.4, 0),
                 (1413, MOD_QPSK, 2, 1, 1000, 28.0, -2.713, -0.01874, 33.0, 1),
                 (1408, MOD_8PSK, 2, 1, 1200, 31.7, 3.641, 940.2 / 65536.0, 17.5, 2))
P96_PRE       = 2
P96_DRAWS     = 24
P96_SETS      = (0, 1, 0, 1, 2)
P96_ESN0      = (27.0, 31.0)
P96_FOFF      = (0.015, 0.02)
P96_GATE_DB   = (19.5, 20.0)
P96_TAU_HALF  = 15
P96_OFF_GRID  = (0.15, 0.85)


def refinement_counted(slot):
    preamble = 32.0 * (slot.pre + 1)
    reach = (slot.nsym - preamble / 2.0 - 8.0) ** 2 / preamble ** 3
    return 10 ** (slot.esn0_db / 10.0) >= BOUND * reach and GATE * reach <= GATE_CAP


# The threshold 48 D^2 / P^3 is drawn in the half decibel below the 20 dB
# hold, where a preamble estimate that falls short of the hold skips the
# postamble. Each timing offset keeps at least 0.15 of a sample step away
# from the sample grid.
def p96_burst(rng, mf_sel):
    preamble = 32.0 * (P96_PRE + 1)
    gate = 10 ** (float(rng.uniform(*P96_GATE_DB)) / 10.0)
    nsym = int(np.floor(np.sqrt(preamble ** 3 * gate / GATE) + preamble / 2.0 + 8.0))
    modulation = int(rng.integers(0, 4))
    a_bits = random_code(rng, nsym, modulation, P96_PRE, 1)
    esn0_db = float(rng.uniform(*P96_ESN0))
    foff = float(rng.choice((-1.0, 1.0)) * rng.uniform(*P96_FOFF))
    tau = (int(rng.integers(-P96_TAU_HALF, P96_TAU_HALF)) + float(rng.uniform(*P96_OFF_GRID))) / 2.0
    ppm = float(rng.uniform(-DRIFT_MAX, DRIFT_MAX))
    return burst(nsym, modulation, P96_PRE, 1, a_bits, esn0_db, tau, foff, ppm, mf_sel)


def freq_p96(rng):
    directed = [burst(*case) for case in P96_CASES]
    drawn = [p96_burst(rng, P96_SETS[n % len(P96_SETS)]) for n in range(P96_DRAWS)]
    for slot in directed + drawn:
        if not refinement_counted(slot):
            raise RuntimeError("N {} at {} dB: the freq bound does not count the postamble".format(
                slot.nsym, slot.esn0_db))
    return by_set(directed, drawn, (0, 1, 2))


# ----------------------------------------------------------------------------
# Timing and drift
# ----------------------------------------------------------------------------

TIMING_CASES = ((989, MOD_QPSK, 3, 1, 170, 30.9, 7.734, 0.01750, -1.8, 1),
                (269, MOD_8PSK, 1, 0, 108, 32.0, 5.144, -0.00103, -22.4, 1),
                (644, MOD_8PSK, 1, 1, 624, 31.3, -1332.0 / 256.0, 0.0105, -16.0, 0))
TIMING_DRAWS = 24
TIMING_NSYM  = (200, 1200)


def timing_bounds(rng):
    directed = [burst(*case) for case in TIMING_CASES]
    drawn = []
    for n in range(TIMING_DRAWS):
        pre = int(rng.integers(0, 4))
        nsym = int(rng.integers(max(TIMING_NSYM[0], 32 * (pre + 1) + 80), TIMING_NSYM[1]))
        drawn.append(random_burst(rng, nsym, pre, float(rng.uniform(*ESN0_RANGE)), n % 2))
    return by_set(directed, drawn)


# ----------------------------------------------------------------------------
# Early stop after one iteration
# ----------------------------------------------------------------------------

# Modulation, N, preamble code, pilots and A. The first is the pi/2-BPSK
# code of base graph 2 at Zc = 28, and the last QPSK code is on base graph 1.
# All but the first are sent at 20 dB, and none has its refinement threshold
# 48 D^2 / P^3 between 15 and 20 dB, so that the run judges the decoder
# rather than the estimates at high Es/N0. A wrong channel LLR sign at 20 dB
# has a probability of about 1e-23 per QPSK bit.
EARLY_CODES  = ((MOD_PI2BPSK, 393, 1, 1, 189),
                (MOD_PI2BPSK, 300, 0, 0, 100),
                (MOD_PI2BPSK, 800, 3, 1, 300),
                (MOD_QPSK, 600, 2, 0, 400),
                (MOD_QPSK, 1000, 3, 1, 576),
                (MOD_QPSK, 1200, 1, 0, 1600))
EARLY_ESN0   = (30.0, 20.0)
EARLY_FOFF   = 0.01
EARLY_TAU    = 0.4
LLR_RANGE    = (0.5, 8.0)


# One iteration of the float receiver's layered decoder on channel LLRs of
# the right sign and random magnitude must satisfy every check, or the code
# is no case of one iteration
def one_iteration(rng, slot):
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
    import float_rx

    par = code_params(slot)
    if par["cb"] != 1:
        raise RuntimeError("N {} A {}: one code block expected".format(slot.nsym, slot.a_bits))
    payload = rng.integers(0, 2, slot.a_bits)
    cbits = nrCRCEncode(payload.reshape(-1, 1), "24A").ravel()
    d, _ = ldpc_encode(cbits, par)
    f = interleave(rate_match(d, par["e"], par["ncb"]), QM[slot.modulation])
    llr = (1 - 2 * f) * rng.uniform(*LLR_RANGE, len(f))
    view = SimpleNamespace(zc=par["zc"], modulation=slot.modulation, bg2=par["bg2"], kprime=par["kprime"])
    app = float_rx.recover(llr, view, par["e"])
    settings = float_rx.Settings(max_iter=20, early_stop=True)
    hard, syndrome, iterations = float_rx.decode(app[None, :], par["bg2"], par["zc"], par["layers"], settings)
    if not syndrome[0] or iterations[0] != 1 or np.any(hard[0, :slot.a_bits] != payload):
        raise RuntimeError("N {} A {}: float decoder took {} iterations".format(slot.nsym, slot.a_bits,
                                                                                 iterations[0]))


def early_stop(rng):
    slots = []
    for n, (modulation, nsym, pre, pilots, a_bits) in enumerate(EARLY_CODES):
        slot = Slot(0, nsym, modulation, pre, pilots, a_bits, superframe=1, esn0_db=EARLY_ESN0[n > 0],
                    tau=float(rng.uniform(-EARLY_TAU, EARLY_TAU)), foff=float(rng.uniform(-EARLY_FOFF, EARLY_FOFF)))
        one_iteration(rng, slot)
        slots.append(slot)
    place(slots, 1000)
    return dict(slots=slots, segments=[(0, 6)], floor_esn0_db=QUIET_ESN0, mf_sel=0)


# ----------------------------------------------------------------------------
# Every coefficient set, constellation and preamble length from 12 to 33 dB
# ----------------------------------------------------------------------------

# Modulation, preamble code and pilots of each draw. Every set takes the 24
# combinations in its own random order, so SWEEP_PER_SET = 24 sends each once.
SWEEP_KINDS      = tuple((modulation, pre, pilots) for modulation in range(4) for pre in (0, 1, 3)
                         for pilots in (0, 1))
SWEEP_PER_SET    = 24
SWEEP_ESN0       = (12.0, 33.0)
SWEEP_TAU_MAX    = 8.0
SWEEP_NSYM_MAX   = 4096
SWEEP_DATA_MIN   = 96
SWEEP_EDGE       = 0.25
SWEEP_EDGE_SPAN  = 0.03


# One offset in four lies within 3% of its limit, on either side
def sweep_offset(rng, limit):
    if rng.uniform() < SWEEP_EDGE:
        return float(rng.choice((-1.0, 1.0)) * limit * rng.uniform(1.0 - SWEEP_EDGE_SPAN, 1.0))
    return float(rng.uniform(-limit, limit))


# Lengths are drawn log-uniform, so that short bursts, where the postamble
# sits close to the preamble, are as common as long ones
def sweep_burst(rng, kind, mf_sel):
    modulation, pre, pilots = kind
    low = 32 * (pre + 1) + UW_LEN + SWEEP_DATA_MIN
    for _ in range(50):
        nsym = int(np.exp(rng.uniform(np.log(low), np.log(SWEEP_NSYM_MAX + 1))))
        try:
            a_bits = random_code(rng, nsym, modulation, pre, pilots)
        except RuntimeError:
            continue
        return burst(nsym, modulation, pre, pilots, a_bits, float(rng.uniform(*SWEEP_ESN0)),
                     sweep_offset(rng, SWEEP_TAU_MAX), sweep_offset(rng, FOFF_MAX), sweep_offset(rng, DRIFT_MAX),
                     mf_sel)
    raise RuntimeError("no supported burst for modulation {} P {}".format(modulation, 32 * (pre + 1)))


# Set s runs in superframe s + 1, after the sets below it
def bounds_sweep(rng):
    directed = [burst(*case) for case in FREQ_CASES]
    slots = []
    position = 1000
    for mf_sel in range(len(ROLLOFFS)):
        order = rng.permutation(len(SWEEP_KINDS))[:SWEEP_PER_SET]
        group = [slot for slot in directed if slot.mf_sel == mf_sel]
        group += [sweep_burst(rng, SWEEP_KINDS[n], mf_sel) for n in order]
        position = place(group, position) + SET_GAP
        slots += group
    for tag, slot in enumerate(slots):
        slot.user_tag = tag
    return dict(slots=slots, segments=[(0, 6)], floor_esn0_db=QUIET_ESN0, level=BURST_LEVEL)


BOUNDS_SCENARIOS = dict(freq_gate=freq_gate, freq_p96=freq_p96, timing_bounds=timing_bounds,
                        early_stop=early_stop, bounds_sweep=bounds_sweep)

__all__ = ["BOUNDS_SCENARIOS"]
