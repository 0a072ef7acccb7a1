#!/usr/bin/env python3
# ============================================================================
# pbd_gen.py : burst, plan and expected-payload generator
# ============================================================================

import argparse
import functools
import os
import sys
import zlib
from dataclasses import dataclass

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrLDPCEncode import nrLDPCEncode, _load_basegraph, _encode_thangaraj
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import rrc_coefs  # noqa: E402

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

MOD_PI2BPSK, MOD_QPSK, MOD_8PSK, MOD_16APSK = 0, 1, 2, 3
QM = {MOD_PI2BPSK: 1, MOD_QPSK: 2, MOD_8PSK: 3, MOD_16APSK: 4}

KIND_BURST, KIND_EMPTY, KIND_MUTED, KIND_NONE, KIND_BAD_CRC = 0, 1, 2, 3, 4

UW_LEN       = 16
PILOT_PERIOD = 64
PILOT_FIRST  = 60
ZC_MAX       = 128
LLR_ROWS     = 52
KCB_BG1      = 2816
KCB_BG2      = 1280
CRC24A_POLY  = 0x864CFB
CRC24B_POLY  = 0x800063
SEARCH_HALF  = 16
MF_HALF      = 16
ROLLOFFS     = (0.05, 0.1, 0.2, 0.35)
LEVEL        = 1024.0      # one unit of amplitude in LSB: 512 LSB RMS per component
FULL_SCALE   = 2047
TX_SPAN      = 24          # shaping filter half span in symbols
APSK_RATIO   = 2.85

# Payload slot bytes by PAY_SLOT. The reserved value 3 acts as 0.
PAY_SLOT_BYTES = (512, 1024, 2048, 512)

LIFT_SETS = ((2, 4, 8, 16, 32, 64, 128, 256),
             (3, 6, 12, 24, 48, 96, 192, 384),
             (5, 10, 20, 40, 80, 160, 320),
             (7, 14, 28, 56, 112, 224),
             (9, 18, 36, 72, 144, 288),
             (11, 22, 44, 88, 176, 352),
             (13, 26, 52, 104, 208),
             (15, 30, 60, 120, 240))


# ----------------------------------------------------------------------------
# Slot description
# ----------------------------------------------------------------------------

@dataclass
class Slot:
    rel_start: int
    nsym: int
    modulation: int = MOD_QPSK
    pre: int = 1
    pilots: int = 0
    a_bits: int = 200
    superframe: int = 0
    kind: int = KIND_BURST
    esn0_db: float = 15.0
    tau: float = 0.0
    foff: float = 0.0
    drift: float = 0.0
    phase_noise: float = 0.0
    contention: int = 0
    rv: int = 0
    rsvd0: int = 0
    rsvd1: int = 0
    parity_flip: int = 0
    group: int = 0
    user_tag: int = -1
    mf_sel: int = -1
    gain_db: float = 0.0
    fail_block: int = -1


# ----------------------------------------------------------------------------
# Code parameters
# ----------------------------------------------------------------------------

@functools.lru_cache(maxsize=None)
def lifting_size(kb, kprime):
    best = None
    for set_index, sizes in enumerate(LIFT_SETS):
        for z in sizes:
            if kb * z >= kprime and (best is None or z < best[0]):
                best = (z, set_index)
    return best


def data_symbols(nsym, pre, pilots):
    preamble = 32 * (pre + 1)
    region = nsym - preamble - UW_LEN
    if region <= 0:
        return region, 0
    pilot_count = 0
    if pilots:
        pilot_count = 4 * (region // PILOT_PERIOD) + max(0, region % PILOT_PERIOD - PILOT_FIRST)
    return region, region - pilot_count


def segment(b_bits, bg2):
    """Code block count C, K' and the known bits at the start of block 0."""
    kcb = KCB_BG2 if bg2 else KCB_BG1
    if b_bits <= kcb:
        return 1, b_bits, 0
    blocks = -(-b_bits // (kcb - 24))
    kprime = -(-(b_bits + 24 * blocks) // blocks)
    return blocks, kprime, blocks * kprime - b_bits - 24 * blocks


def block_lengths(g_bits, qm, blocks):
    """E_r of every block and the first block of the larger share."""
    syms = g_bits // qm
    split = blocks - syms % blocks
    return [qm * (syms // blocks) + (qm if r >= split else 0) for r in range(blocks)], split


def code_params(slot, pay_slot=0, rate_cap=True):
    qm = QM[slot.modulation]
    region, syms = data_symbols(slot.nsym, slot.pre, slot.pilots)
    g = syms * qm
    a = slot.a_bits
    result = dict(supported=0, bg2=0, zc=0, ils=0, kb=0, k=0, filler=0, ncb=0, e=g,
                  kprime=a + 24, layers=0, qm=qm, data_syms=syms, region=region,
                  g=g, cb=1, known=0, e_split=1, e_blocks=[g])
    if slot.nsym < 64 or slot.nsym > 4096 or slot.rv != 0 or slot.rsvd0 != 0 or slot.rsvd1 != 0:
        return result
    if a == 0 or syms <= 0 or -(-a // 8) > PAY_SLOT_BYTES[pay_slot]:
        return result
    bg2 = a <= 292 or 100 * a <= 67 * g
    blocks, kprime, known = segment(a + 24, bg2)
    e_blocks, split = block_lengths(g, qm, blocks)
    result.update(e=e_blocks[0], kprime=kprime, cb=blocks, known=known, e_split=split, e_blocks=e_blocks)
    if bg2:
        b = a + 24
        kb = 10 if b > 640 else 9 if b > 560 else 8 if b > 192 else 6
    else:
        kb = 22
    z, ils = lifting_size(kb, kprime)
    if z > ZC_MAX:
        return result

    # rate cap: K' and the two punctured columns within the smallest block
    if rate_cap and kprime + 2 * z > min(e_blocks):
        return result
    k = (10 if bg2 else 22) * z
    ncb = (50 if bg2 else 66) * z
    filler = k - kprime
    cols_tx = 2 + -(-min(max(e_blocks) + filler, ncb) // z)
    if cols_tx > LLR_ROWS:
        return result
    layers = max(4, cols_tx - (10 if bg2 else 22))
    layers = min(layers, 42 if bg2 else 46)
    result.update(supported=1, bg2=int(bg2), zc=z, ils=ils, kb=kb, k=k, filler=filler,
                  ncb=ncb, layers=layers)
    return result


# ----------------------------------------------------------------------------
# CRC, LDPC and rate matching
# ----------------------------------------------------------------------------

# Received bits are checked with the project's own CRC, while every burst
# takes its CRC24A and CRC24B from nrCRCEncode
def crc24(bits, poly):
    reg = 0
    for b in bits:
        top = (reg >> 23) & 1
        reg = (reg << 1) & 0xFFFFFF
        if top ^ int(b):
            reg ^= poly
    return np.array([(reg >> (23 - i)) & 1 for i in range(24)], dtype=np.int64)


def crc24a(bits):
    return crc24(bits, CRC24A_POLY)


def crc24b(bits):
    return crc24(bits, CRC24B_POLY)


def code_blocks(b_seq, par):
    """Split the payload and CRC24A sequence into code blocks of K' bits.
    Block 0 starts with the known zero bits, and with C > 1 every block
    ends in CRC24B over its first K' - 24 bits."""
    if par["cb"] == 1:
        return [b_seq]
    blocks = []
    taken = 0
    for r in range(par["cb"]):
        known = par["known"] if r == 0 else 0
        share = par["kprime"] - 24 - known
        body = np.concatenate([np.zeros(known, dtype=np.int64), b_seq[taken:taken + share]])
        taken += share
        blocks.append(nrCRCEncode(body.reshape(-1, 1), "24B").ravel())
    if taken != len(b_seq):
        raise RuntimeError("code blocks hold {} of {} bits".format(taken, len(b_seq)))
    return blocks


@functools.lru_cache(maxsize=None)
def base_graph(ils, bg):
    graph = _load_basegraph(ils, bg)
    graph.flags.writeable = False
    return graph


# Code word index of every lane of every circulant, and the first index row
# of each base-graph row, for np.add.reduceat
@functools.lru_cache(maxsize=None)
def check_gather(ils, bg, z):
    lanes = np.arange(z)
    index = []
    starts = []
    count = 0
    for row in base_graph(ils, bg):
        used = np.flatnonzero(row >= 0)
        shifts = row[used].astype(np.int64)
        index.append(used[:, None] * z + (lanes[None, :] + shifts[:, None]) % z)
        starts.append(count)
        count += len(used)
    return np.concatenate(index), np.array(starts, dtype=np.int64)


def syndrome_ok(ils, bg, z, codeword):
    index, starts = check_gather(ils, bg, z)
    return not (np.add.reduceat(codeword[index], starts, axis=0) & 1).any()


def ldpc_encode(cbits, par):
    # py3gpp nrLDPCEncode picks the shift set from K instead of Zc, so the
    # encoder is called with the set that holds Zc and the codeword is checked
    z, ils, bg = par["zc"], par["ils"], 2 if par["bg2"] else 1
    msg = np.concatenate([cbits, np.zeros(par["filler"], dtype=np.int64)])
    codeword = np.array(_encode_thangaraj(base_graph(ils, bg), z, msg), dtype=np.int64) % 2
    if not syndrome_ok(ils, bg, z, codeword):
        raise RuntimeError("LDPC codeword fails its own parity check")
    d = codeword[2 * z:].copy()
    d[par["kprime"] - 2 * z:par["k"] - 2 * z] = -1
    return d, codeword


def py3gpp_agrees(cbits, par, d):
    cbs = np.concatenate([cbits, -np.ones(par["filler"], dtype=np.int64)]).reshape(-1, 1)
    try:
        ref = nrLDPCEncode(cbs, 2 if par["bg2"] else 1, algo="thangaraj").ravel().astype(np.int64)
    except (ValueError, AssertionError):
        return False
    return np.array_equal(ref, d)


def rate_match(d, e_len, ncb):
    valid = d[:ncb][d[:ncb] >= 0]
    reps = -(-e_len // len(valid))
    return np.tile(valid, reps)[:e_len]


def interleave(e, qm):
    return e.reshape(qm, len(e) // qm).ravel(order="F")


def encode_slot(slot, par, rng, check_py3gpp):
    """Payload bits and the interleaved bits of every code block, block 0 first."""
    a = rng.integers(0, 2, slot.a_bits)
    c = nrCRCEncode(a.reshape(-1, 1), "24A").ravel()
    if slot.kind == KIND_BAD_CRC:
        c[-1] ^= 1
    disagree = 0
    f_blocks = []
    for r, cbits in enumerate(code_blocks(c, par)):
        e_len = par["e_blocks"][r]
        try:
            d, _ = ldpc_encode(cbits, par)
        except RuntimeError:
            # A slot that must fail may carry any bits where the encoder
            # cannot make a code word (base graph 1 at Zc 104)
            if slot.kind != KIND_BAD_CRC:
                raise
            d = rng.integers(0, 2, par["ncb"])
            d[par["kprime"] - 2 * par["zc"]:par["k"] - 2 * par["zc"]] = -1
        if check_py3gpp and slot.kind == KIND_BURST and not py3gpp_agrees(cbits, par, d):
            disagree += 1
        e = rate_match(d, e_len, par["ncb"])
        f = interleave(e, par["qm"])
        if check_py3gpp and par["qm"] in (1, 2, 4):
            mod_name = {1: "pi/2-BPSK", 2: "QPSK", 4: "16QAM"}[par["qm"]]
            ref = nrRateMatchLDPC(d.reshape(-1, 1).astype(float), e_len, 0, mod_name, 1)
            if not np.array_equal(np.asarray(ref, dtype=np.int64), f):
                raise RuntimeError("rate matching disagrees with py3gpp")
        f_blocks.append(f)

    # A failing block is sent as random bits, which no decoder can take
    # for a code word of its own
    if 0 <= slot.fail_block < par["cb"]:
        f_blocks[slot.fail_block] = rng.integers(0, 2, par["e_blocks"][slot.fail_block])
    return a, np.concatenate(f_blocks), disagree


# ----------------------------------------------------------------------------
# Burst symbols
# ----------------------------------------------------------------------------

def prbs9(seed, count):
    state = seed
    out = np.zeros(count, dtype=np.int64)
    for n in range(count):
        b = ((state >> 8) ^ (state >> 4)) & 1
        out[n] = b
        state = ((state << 1) | b) & 0x1FF
    return out


def known_qpsk(seed, count):
    bits = prbs9(seed, 2 * count)
    return ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / np.sqrt(2)


PREAMBLE = known_qpsk(0x1FF, 128)
UW = known_qpsk(0x0A5, UW_LEN)
PILOT = known_qpsk(0x1C3, 4)


def apsk_points():
    r1 = 4.0 / np.sqrt(4.0 + 12.0 * APSK_RATIO ** 2)
    r2 = APSK_RATIO * r1
    table = np.zeros(16, dtype=complex)
    quad_bits = (0b00, 0b01, 0b11, 0b10)
    for q in range(4):
        table[(quad_bits[q] << 2) | 0b11] = r1 * np.exp(1j * (q + 0.5) * np.pi / 2)
        outer = (0b10, 0b00, 0b01) if q % 2 == 0 else (0b01, 0b00, 0b10)
        for p in range(3):
            angle = (3 * q + p + 0.5) * np.pi / 6
            table[(quad_bits[q] << 2) | outer[p]] = r2 * np.exp(1j * angle)
    return table


APSK = apsk_points()


def map_groups(groups, modulation, index):
    """Symbols of Qm-bit groups sent at burst symbol positions index."""
    if modulation == MOD_PI2BPSK:
        return (1 - 2 * groups[:, 0]) * np.exp(1j * np.pi / 4 * (1 + 2 * (index % 2)))
    if modulation == MOD_QPSK:
        return ((1 - 2 * groups[:, 0]) + 1j * (1 - 2 * groups[:, 1])) / np.sqrt(2)
    if modulation == MOD_8PSK:
        label = groups[:, 0] * 4 + groups[:, 1] * 2 + groups[:, 2]
        inverse = np.zeros(8, dtype=np.int64)
        for m in range(8):
            inverse[m ^ (m >> 1)] = m
        return np.exp(1j * np.pi / 4 * inverse[label])
    label = groups[:, 0] * 8 + groups[:, 1] * 4 + groups[:, 2] * 2 + groups[:, 3]
    return APSK[label]


def map_symbols(bits, modulation, first_index):
    groups = bits.reshape(-1, QM[modulation])
    return map_groups(groups, modulation, first_index + np.arange(len(groups)))


def burst_symbols(slot, par, fbits):
    preamble_len = 32 * (slot.pre + 1)
    symbols = np.zeros(slot.nsym, dtype=complex)
    symbols[:preamble_len] = PREAMBLE[:preamble_len]
    region = np.arange(par["region"])
    pilot = region % PILOT_PERIOD >= PILOT_FIRST if slot.pilots else np.zeros(len(region), dtype=bool)
    symbols[preamble_len + region[pilot]] = PILOT[region[pilot] % PILOT_PERIOD - PILOT_FIRST]
    data = preamble_len + region[~pilot]
    qm = par["qm"]
    groups = fbits[:qm * len(data)].reshape(-1, qm)
    symbols[data] = map_groups(groups, slot.modulation, data)
    symbols[slot.nsym - UW_LEN:] = UW
    return symbols


# ----------------------------------------------------------------------------
# Pulse shaping
# ----------------------------------------------------------------------------

def rrc(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.zeros_like(t)
    # np.isclose at its default tolerances, written out for speed
    centre = np.abs(t) <= 1e-8
    edge = np.abs(np.abs(t) - 1.0 / (4.0 * beta)) <= 1e-8 + 1e-5 * (1.0 / (4.0 * beta))
    rest = ~(centre | edge)
    out[centre] = 1.0 + beta * (4.0 / np.pi - 1.0)
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    tr = t[rest]
    out[rest] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) \
        / (np.pi * tr * (1 - (4 * beta * tr) ** 2))
    return out


def rrc_norm(beta):
    taps = rrc(np.arange(-TX_SPAN * 2, TX_SPAN * 2 + 1) / 2.0, beta)
    return 1.0 / np.sqrt(np.sum(taps ** 2))


def mf_coefficients():
    return [rrc_coefs.mf_set(index) for index in range(len(ROLLOFFS))]


def shape(symbols, tau, beta, length, drift=0.0):
    # symbol k is centred on sample 2 (k (1 + drift) + tau) of the returned block
    period = 1.0 + drift
    norm = rrc_norm(beta) / np.sqrt(period)
    centre = np.arange(len(symbols)) * period + tau
    lo = np.maximum(0, np.floor(2 * (centre - TX_SPAN * period)).astype(np.int64))
    hi = np.minimum(length, np.ceil(2 * (centre + TX_SPAN * period)).astype(np.int64) + 1)
    width = np.maximum(hi - lo, 0)

    # pulses of every symbol, one row each
    span = int(width.max()) if len(width) else 0
    offset = np.arange(span)
    inside = offset[None, :] < width[:, None]
    n = lo[:, None] + offset[None, :]
    t = (n[inside] / 2.0 - np.broadcast_to(centre[:, None], n.shape)[inside]) / period
    pulses = np.zeros(n.shape, dtype=complex)
    pulses[inside] = np.broadcast_to((symbols * norm)[:, None], n.shape)[inside] * rrc(t, beta)

    # Each sample adds its terms in symbol order, so the sums round as they
    # did when the symbols were added one at a time. The symbols that reach
    # sample n start at first[n] and run while lo stays at or below n.
    out = np.zeros(length, dtype=complex)
    if not len(symbols):
        return out
    n = np.arange(length)
    first = np.searchsorted(hi, n, side="right")
    for term in range(len(symbols)):
        k = first + term
        reach = k < len(symbols)
        reach[reach] = lo[k[reach]] <= n[reach]
        if not reach.any():
            break
        out[reach] += pulses[k[reach], n[reach] - lo[k[reach]]]
    return out


# ----------------------------------------------------------------------------
# Stream assembly
# ----------------------------------------------------------------------------

def to_hex(value, width):
    return format(value & ((1 << (4 * width)) - 1), "0{}x".format(width))


# Fields that grew with multi-block bursts keep their old width up to the old
# limit, so the files of single-block plans stay as they were
def to_field(value, width):
    return format(value, "0{}x".format(width))


# Bit 0 of the payload is the MSB of byte 0, and byte 0 the low byte of word 0
def pack_payload(bits):
    padded = np.zeros(64 * -(-len(bits) // 64), dtype=np.uint8)
    padded[:len(bits)] = bits
    return np.packbits(padded).view("<u8").tolist()


def build(name, seed, out_dir, check_py3gpp):
    from pbd_scenarios import SCENARIOS
    scenario = SCENARIOS[name]
    rng = np.random.default_rng(zlib.crc32("{}/{}".format(name, seed).encode()))
    plan = scenario(rng)
    slots = plan["slots"]
    beta = ROLLOFFS[plan.get("mf_sel", 3)]
    lead = plan.get("lead", 512)
    tail = plan.get("tail", 2048)
    stream_len = lead + max([s.rel_start + 2 * s.nsym for s in slots if s.kind != KIND_NONE] + [0]) + tail
    noise_between = plan.get("noise_between", True)
    floor_db = plan.get("floor_esn0_db", 15.0)
    pay_slot = plan.get("pay_slot", 0)

    signal = np.zeros(stream_len, dtype=complex)
    noise_var = np.full(stream_len, 10 ** (-floor_db / 10.0) if noise_between else 0.0)
    zero_mask = np.zeros(stream_len, dtype=bool)
    slot_lines = []
    payload_lines = []
    channel_lines = []
    block_lines = []
    mismatches = 0

    for index, slot in enumerate(slots):
        if slot.user_tag < 0:
            slot.user_tag = index
        if not 0 <= slot.rsvd1 < 1024 or not 0 <= slot.a_bits < 16384:
            raise RuntimeError("slot {}: rsvd1 or a_bits does not fit its descriptor field".format(index))
        par = code_params(slot, pay_slot)
        words = []
        origin = lead + slot.rel_start
        if slot.kind != KIND_NONE:
            lo = max(0, origin - 2 * SEARCH_HALF - 2 * MF_HALF)
            hi = min(stream_len, origin + 2 * slot.nsym + 2 * SEARCH_HALF + 2 * MF_HALF)
            if slot.kind == KIND_MUTED:
                zero_mask[lo:hi] = True
            else:
                noise_var[origin:origin + 2 * slot.nsym] = 10 ** (-slot.esn0_db / 10.0)
        if slot.kind in (KIND_BURST, KIND_BAD_CRC) and par["supported"]:
            a, f, disagree = encode_slot(slot, par, rng, check_py3gpp)
            mismatches += disagree
            symbols = burst_symbols(slot, par, f)
            start = origin - 2 * TX_SPAN - 4
            length = 2 * slot.nsym + 4 * TX_SPAN + 8 + int(np.ceil(2 * slot.nsym * abs(slot.drift)))
            slot_beta = beta if slot.mf_sel < 0 else ROLLOFFS[slot.mf_sel]
            block = shape(symbols, slot.tau + (origin - start) / 2.0, slot_beta, length, slot.drift)
            block *= 10 ** (slot.gain_db / 20.0)
            n = np.arange(start, start + length)
            phase = 2 * np.pi * slot.foff * (n - origin) / 2.0 + rng.uniform(-np.pi, np.pi)
            if slot.phase_noise > 0:
                phase += np.cumsum(rng.normal(0.0, slot.phase_noise, length))
            lo = max(0, start)
            signal[lo:start + length] += (block * np.exp(1j * phase))[lo - start:]
            words = pack_payload(a)
        slot_lines.append(" ".join([
            to_hex(index, 4), to_hex(slot.rel_start + lead, 12), to_hex(slot.nsym, 4),
            to_hex(slot.modulation, 1), to_hex(slot.pre, 1), to_hex(slot.pilots, 1),
            to_hex(slot.contention, 1), to_hex(slot.rv, 1), to_hex(slot.rsvd0, 1),
            to_hex(slot.rsvd1, 3), to_field(slot.a_bits, 3), to_hex(slot.superframe, 4),
            to_hex(slot.user_tag, 4), to_hex(slot.parity_flip, 1), to_hex(slot.kind, 1),
            to_hex(int(round(slot.esn0_db * 256)), 4), to_hex(int(round(slot.tau * 256)), 4),
            to_hex(int(round(slot.foff * 65536)), 4), to_hex(par["supported"], 1),
            to_hex(par["bg2"], 1), to_hex(par["zc"], 2), to_hex(par["e"], 4),
            to_hex(par["kprime"], 3), to_hex(par["filler"], 3), to_hex(par["layers"], 2),
            to_hex(slot.group, 2), to_field(len(words), 2)]))
        block_lines.append(" ".join([
            to_hex(index, 4), to_hex(par["cb"], 1), to_hex(par["known"], 1), to_hex(par["e_split"], 1),
            to_hex(par["e_blocks"][-1], 4), to_hex(par["g"], 4), to_hex(slot.fail_block & 0xF, 1)]))
        payload_lines.append(" ".join([to_hex(index, 4)] + [to_hex(w, 16) for w in words]))
        channel_lines.append(" ".join([to_hex(index, 4), to_hex(int(round(slot.drift * 2 ** 22)), 4),
                                       to_hex(int(round(slot.phase_noise * 1e6)), 8)]))

    noise = (rng.normal(size=stream_len) + 1j * rng.normal(size=stream_len)) * np.sqrt(noise_var / 2.0)
    samples = (signal + noise) * plan.get("level", LEVEL)
    samples[zero_mask] = 0
    i_part = np.clip(np.round(samples.real), -FULL_SCALE, FULL_SCALE).astype(np.int64)
    q_part = np.clip(np.round(samples.imag), -FULL_SCALE, FULL_SCALE).astype(np.int64)
    clipped = int(np.sum(np.abs(samples.real) > FULL_SCALE) + np.sum(np.abs(samples.imag) > FULL_SCALE))

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "stream.hex"), "w") as fh:
        words = ((q_part & 0xFFF) << 12) | (i_part & 0xFFF)
        fh.write("\n".join(map("{:06x}".format, words.tolist())))
        fh.write("\n")
    segments = plan.get("segments", [(0, 6)])
    with open(os.path.join(out_dir, "stream_meta.hex"), "w") as fh:
        fh.write("{} {} {}\n".format(to_hex(stream_len, 8), to_hex(len(segments), 4),
                                     to_hex(lead + plan["wrap_at"] if "wrap_at" in plan else 0, 8)))
        for where, interval in segments:
            fh.write("{} {}\n".format(to_hex(where + (lead if where else 0), 8), to_hex(interval, 8)))
    events = plan.get("events", [])
    with open(os.path.join(out_dir, "events.hex"), "w") as fh:
        fh.write(to_hex(len(events), 4) + "\n")
        for kind, where, count in events:
            fh.write("{} {} {}\n".format(to_hex(kind, 1), to_hex(where + lead, 8), to_hex(count, 8)))
    with open(os.path.join(out_dir, "slots.hex"), "w") as fh:
        fh.write(to_hex(len(slots), 4) + "\n" + "\n".join(slot_lines) + "\n")
    with open(os.path.join(out_dir, "payload.hex"), "w") as fh:
        fh.write("\n".join(payload_lines) + "\n")
    with open(os.path.join(out_dir, "blocks.hex"), "w") as fh:
        fh.write("{} {}\n".format(to_hex(len(slots), 4), to_hex(pay_slot, 1)) + "\n".join(block_lines) + "\n")
    with open(os.path.join(out_dir, "channel.hex"), "w") as fh:
        fh.write(to_hex(len(slots), 4) + "\n" + "\n".join(channel_lines) + "\n")
    with open(os.path.join(out_dir, "mf_coef.hex"), "w") as fh:
        for taps in mf_coefficients():
            fh.write("\n".join(to_hex(t, 4) for t in taps) + "\n")
    with open(os.path.join(out_dir, "summary.txt"), "w") as fh:
        fh.write("scenario {} seed {} samples {} clipped {} roll-off {}\n".format(
            name, seed, stream_len, clipped, beta))
        fh.write("py3gpp nrLDPCEncode disagreements (shift set chosen from K): {}\n".format(mismatches))
        rms = np.sqrt(np.mean(i_part[np.abs(signal) > 0] ** 2)) if np.any(np.abs(signal) > 0) else 0.0
        fh.write("burst RMS per component {:.1f} LSB\n".format(rms))
        for line in slot_lines:
            fh.write(line + "\n")
    if clipped:
        print("warning: {} clipped components".format(clipped))
    return stream_len


def main():
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    sys.modules.setdefault("pbd_gen", sys.modules[__name__])
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--check-py3gpp", action="store_true")
    args = parser.parse_args()
    build(args.scenario, args.seed, args.out, args.check_py3gpp)


if __name__ == "__main__":
    main()
