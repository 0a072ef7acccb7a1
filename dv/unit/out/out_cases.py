#!/usr/bin/env python3
# ============================================================================
# out_cases.py : pbd_out unit test slots and payload model
# ============================================================================
"""Writes the slots of the pbd_out unit test with their expected payload.

Each slot is segmented by the rules of the interface specification, its
blocks carry CRC24B and the whole payload CRC24A, both computed here by a
plain shift register. The model packs the blocks' bits back to back as the
specification places them in the payload slot. Usage:
out_cases.py <output file> <seed>
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "ldpc"))
from ldpc_cases import segment  # noqa: E402

CRC24A = 0x864CFB
CRC24B = 0x800063
CRC_BITS = 24
SLOT_BYTES = {0: 512, 1: 1024, 2: 2048, 3: 512}

RSN_NONE = 0
RSN_UNSUPPORTED = 3
RSN_OVERFLOW = 7
RSN_FLUSH = 8


# ============================================================================
# CRC and bit order
# ============================================================================

def crc(bits, poly):
    register = 0
    for bit in bits:
        feedback = ((register >> 23) & 1) ^ int(bit)
        register = (register << 1) & 0xFFFFFF
        if feedback:
            register ^= poly
    return [(register >> (23 - n)) & 1 for n in range(CRC_BITS)]


def words_of(bits):
    """Bit t in byte t/8 at bit 7 - t mod 8, bytes little-endian in 64-bit words."""
    words = []
    for start in range(0, len(bits), 64):
        word = 0
        for n, bit in enumerate(bits[start:start + 64]):
            word |= int(bit) << ((n // 8) * 8 + 7 - (n % 8))
        words.append(word)
    return words


# ============================================================================
# One slot
# ============================================================================

def make_slot(rng, a_bits, bg2, pay_slot, reason=RSN_NONE, weak=None, silent=None,
              stop_at=None, llr_zero=0, flip=0):
    """Blocks as the decoder hands them over, and the expected payload and report.

    weak is a block that fails its checks, silent one whose errors its own
    CRC misses, stop_at the first block that is not decoded.
    """
    count, kprime, known, _ = segment(a_bits, bg2)
    payload = list(rng.integers(0, 2, a_bits))
    sequence = payload + crc(payload, CRC24A)
    blocks = []
    if count == 1:
        blocks.append(list(sequence))
    else:
        start = 0
        for block in range(count):
            lead = known if block == 0 else 0
            share = kprime - CRC_BITS - lead
            bits = [0] * lead + sequence[start:start + share]
            start += share
            blocks.append(bits + crc(bits, CRC24B))

    items = []
    stream = []
    # A rejected or undetected slot has no block
    if a_bits == 0:
        blocks = []
    for block, bits in enumerate(blocks):
        if stop_at is not None and block >= stop_at:
            items.append(dict(decoded=0, syndrome=0, crc=0, iterations=0, words=[]))
            continue
        out = list(bits)
        syndrome_ok = crc_ok = 1
        if block in (weak, silent):
            for position in rng.choice(kprime - CRC_BITS, 3, replace=False):
                out[position] ^= 1
            if block == weak:
                syndrome_ok = int(rng.integers(0, 2))
                crc_ok = 0
        iterations = int(rng.integers(1, 33))
        items.append(dict(decoded=1, syndrome=syndrome_ok, crc=crc_ok, iterations=iterations,
                          words=words_of(out)))
        if count == 1:
            stream += out
        else:
            lead = known if block == 0 else 0
            stream += out[lead:kprime - CRC_BITS]

    decoded = [item for item in items if item["decoded"]]
    decoded_all = reason == RSN_NONE and len(decoded) == count
    whole_ok = decoded_all and not any(crc(stream, CRC24A))
    syndrome_ok = decoded_all and all(item["syndrome"] for item in decoded)
    crc_ok = decoded_all and all(item["crc"] for item in decoded) and (count == 1 or whole_ok)
    written = stream[:a_bits]
    if flip:
        written = list(written)
        written[flip - 1] ^= 1
        whole_ok = False
    good = syndrome_ok and crc_ok and whole_ok and not llr_zero
    failed = sum(1 for item in decoded if not (item["syndrome"] and item["crc"]))
    return dict(
        pay_slot=pay_slot, reason=reason, llr_zero=llr_zero, a_bits=a_bits, bg2=bg2,
        cb_last=count - 1, known=known, kprime=kprime, items=items, flip=flip,
        crc_ok=int(crc_ok), syndrome_ok=int(syndrome_ok), good=int(good),
        iterations=max((item["iterations"] for item in decoded), default=0) if decoded_all else 0,
        cb_failed=failed if decoded_all else 0,
        written=words_of(written))


def slot_list(rng):
    slots = []
    # 512-byte slots first, C = 1 at full size and a staging upset behind a
    # full ring, then multi-block bursts up to each slot size
    for n in range(40):
        a_bits = 2792 if n % 5 == 0 else int(rng.integers(1, 2793))
        kind = int(rng.integers(0, 10))
        if kind == 0:
            slots.append(make_slot(rng, 0, 1, 0, reason=int(rng.choice([1, 2, 3, 4, 5, 9]))))
        elif kind == 1:
            slots.append(make_slot(rng, a_bits, 1, 0, weak=0))
        elif kind == 2:
            slots.append(make_slot(rng, a_bits, 1, 0, stop_at=0, reason=RSN_FLUSH))
        else:
            slots.append(make_slot(rng, a_bits, 1, 0, llr_zero=int(rng.random() < 0.1)))
    slots[8] = make_slot(rng, 2000, 0, 0, flip=int(rng.integers(1, 2001)))
    for a_bits in (1261, 2513, 3001, 4000):
        slots.append(make_slot(rng, a_bits, 1, 0))
    slots.append(make_slot(rng, 3900, 0, 3))
    slots.append(make_slot(rng, 4090, 1, 3, weak=1))

    # 1,024-byte slots: C up to 7, a bad block, a silent error, flushes and drops
    for a_bits in (5002, 6300, 8000, 8192):
        slots.append(make_slot(rng, a_bits, 1, 1))
    slots.append(make_slot(rng, 6300, 0, 1))
    slots.append(make_slot(rng, 7000, 1, 1, weak=3))
    slots.append(make_slot(rng, 7000, 1, 1, silent=2))
    slots.append(make_slot(rng, 5500, 1, 1, stop_at=2, reason=RSN_FLUSH))
    slots.append(make_slot(rng, 5500, 1, 1, stop_at=3, reason=RSN_OVERFLOW))
    slots.append(make_slot(rng, 4700, 1, 1, stop_at=0, reason=RSN_OVERFLOW))
    slots.append(make_slot(rng, 0, 1, 1, reason=RSN_UNSUPPORTED))

    # 2,048-byte slots: C of 8 and 9 and every known-bit count seen
    for a_bits in (10100, 11000, 11250, 16383, 9000, 12600, 16000):
        bg2 = 0 if a_bits >= 11250 else 1
        slots.append(make_slot(rng, a_bits, bg2, 2))
    slots.append(make_slot(rng, 10100, 1, 2, weak=8))
    slots.append(make_slot(rng, 10100, 1, 2, stop_at=5, reason=RSN_FLUSH))
    for _ in range(12):
        # Base graph 2 keeps C within nine only up to A = 11,280
        a_bits = int(rng.integers(1, 16384))
        slots.append(make_slot(rng, a_bits, int(a_bits <= 11280 and rng.random() < 0.5), 2))

    # Budget: full single blocks and a nine-block burst, no backpressure
    for a_bits in (2792, 2792, 10100, 2792):
        slots.append(make_slot(rng, a_bits, int(a_bits > 2792), 2))
    return slots


# ============================================================================
# Output
# ============================================================================

def main():
    out_path, seed = sys.argv[1], int(sys.argv[2])
    rng = np.random.default_rng(seed)
    slots = slot_list(rng)
    lines = [f"{len(slots)}"]
    for slot in slots:
        assert (slot["a_bits"] + 7) // 8 <= SLOT_BYTES[slot["pay_slot"]]
        lines.append(" ".join(str(slot[key]) for key in (
            "pay_slot", "reason", "llr_zero", "a_bits", "bg2", "cb_last", "known", "kprime",
            "flip", "crc_ok", "syndrome_ok", "good", "iterations", "cb_failed")))
        for item in slot["items"]:
            lines.append(f"{item['decoded']} {item['syndrome']} {item['crc']} "
                         f"{item['iterations']} {len(item['words'])}")
            lines.extend(f"{word:016x}" for word in item["words"])
        lines.append(f"{len(slot['written'])}")
        lines.extend(f"{word:016x}" for word in slot["written"])
        print(f"A={slot['a_bits']} C={slot['cb_last'] + 1} K'={slot['kprime']} "
              f"known={slot['known']} slot={slot['pay_slot']} reason={slot['reason']} "
              f"good={slot['good']} crc_ok={slot['crc_ok']} failed={slot['cb_failed']} "
              f"words={len(slot['written'])}")
    with open(out_path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
