#!/usr/bin/env python3
# ============================================================================
# code_params.py : code parameters of a slot descriptor
# ============================================================================
"""Code parameters of a slot descriptor, with code-block segmentation.

derive() returns a dict of the parameters of a supported entry or the string
"unsupported". Run as a script it writes test vectors for the pbd_plan unit
test: one line per descriptor with the inputs of INPUT_FIELDS followed by the
expected fields in the order of VECTOR_FIELDS (unsupported entries carry
zeros). Lines are grouped by payload slot setting, because the setting is
static. With --guard it writes entries whose parameters are derived with base
graph 1 forced, for a test that forces the graph choice of pbd_plan, so that
the rule on LLR rows can refuse them.
"""

import argparse
import math
import random
import sys

# TS 38.212 Table 5.3.2-1, lifting sizes up to 128
LIFT_SETS = {
    0: [2, 4, 8, 16, 32, 64, 128],
    1: [3, 6, 12, 24, 48, 96],
    2: [5, 10, 20, 40, 80],
    3: [7, 14, 28, 56, 112],
    4: [9, 18, 36, 72],
    5: [11, 22, 44, 88],
    6: [13, 26, 52, 104],
    7: [15, 30, 60, 120],
}

UW_LEN = 16
PILOT_PERIOD = 64
PILOT_FIRST = 60
CRC_LEN = 24
CORE_LAYERS = 4
KCB = {True: 1280, False: 2816}
MAX_BLOCKS = 9
LLR_ROWS = 52
A_MAX = (1 << 14) - 1

# PAY_SLOT setting to slot bytes, 3 is reserved and taken as 512
SLOT_BYTES = {0: 512, 1: 1024, 2: 2048, 3: 512}

INPUT_FIELDS = ["nsym", "pre", "modulation", "pilots", "a_bits", "pay_slot"]
VECTOR_FIELDS = ["supported", "bg2", "ils", "zc", "kb", "kprime", "k", "filler",
                 "ncb", "e", "data_syms", "qm", "layers", "cb_last", "known", "e_split"]


def pilot_count(region):
    full, tail = divmod(region, PILOT_PERIOD)
    return 4 * full + max(0, tail - PILOT_FIRST)


def segment(b_bits, bg2):
    """Block count C, block length K' and known bits for B bits."""
    kcb = KCB[bg2]
    if b_bits <= kcb:
        return 1, b_bits, 0
    blocks = math.ceil(b_bits / (kcb - CRC_LEN))
    kprime = math.ceil((b_bits + CRC_LEN * blocks) / blocks)
    known = blocks * kprime - b_bits - CRC_LEN * blocks
    assert 0 <= known < blocks
    return blocks, kprime, known


def block_bits(symbols, qm, blocks):
    """E_r of every block, block 0 first."""
    share, extra = divmod(symbols, blocks)
    return [qm * share if r < blocks - extra else qm * share + qm for r in range(blocks)]


def derive(nsym, pre, modulation, pilots, a_bits, pay_slot=0, rv=0, reserved=0, graph_2=None,
           row_limit=LLR_ROWS, rate_check=True):
    """Return a dict of code parameters, or "unsupported".

    graph_2 overrides the base graph choice when it is not None, row_limit
    None lifts the rule on LLR rows, and rate_check False lifts the cap on the
    effective code rate.
    """
    if nsym < 64 or nsym > 4096 or rv != 0 or reserved != 0 or a_bits == 0:
        return "unsupported"
    if math.ceil(a_bits / 8) > SLOT_BYTES[pay_slot]:
        return "unsupported"
    preamble = 32 * (pre + 1)
    region = nsym - preamble - UW_LEN
    if region <= 0:
        return "unsupported"
    pil = pilot_count(region) if pilots else 0
    data_syms = region - pil
    if data_syms <= 0:
        return "unsupported"
    qm = modulation + 1
    g_bits = data_syms * qm
    bg2 = a_bits <= 292 or 100 * a_bits <= 67 * g_bits
    if graph_2 is not None:
        bg2 = graph_2
    b_bits = a_bits + CRC_LEN
    blocks, kprime, known = segment(b_bits, bg2)
    assert blocks <= MAX_BLOCKS
    e_list = block_bits(data_syms, qm, blocks)
    if not bg2:
        kb = 22
    elif blocks > 1 or b_bits > 640:
        kb = 10
    elif b_bits > 560:
        kb = 9
    elif b_bits > 192:
        kb = 8
    else:
        kb = 6
    candidates = sorted((z, s) for s, zs in LIFT_SETS.items() for z in zs if kb * z >= kprime)
    if not candidates:
        return "unsupported"
    zc, ils = candidates[0]
    if rate_check and kprime + 2 * zc > min(e_list):
        return "unsupported"
    k = (10 if bg2 else 22) * zc
    filler = k - kprime
    ncb = (50 if bg2 else 66) * zc
    cols_tx = 2 + math.ceil(min(max(e_list) + filler, ncb) / zc)
    if row_limit is not None and cols_tx > row_limit:
        return "unsupported"
    layers = max(CORE_LAYERS, cols_tx - (10 if bg2 else 22))
    layers = min(layers, 42 if bg2 else 46)
    split = next((r for r, e in enumerate(e_list) if e > e_list[0]), blocks)
    return dict(bg2=int(bg2), ils=ils, zc=zc, kb=kb, kprime=kprime, k=k, filler=filler,
                ncb=ncb, e=e_list[0], data_syms=data_syms, qm=qm, layers=layers,
                cb_last=blocks - 1, known=known, e_split=split, e_list=e_list,
                cols_tx=cols_tx, rate_margin=e_list[0] - kprime - 2 * zc)


def vector_line(case, graph_2=None):
    res = derive(*case, graph_2=graph_2)
    if res == "unsupported":
        return " ".join(str(v) for v in list(case) + [0] * len(VECTOR_FIELDS))
    values = [1] + [res[f] for f in VECTOR_FIELDS[1:]]
    return " ".join(str(v) for v in list(case) + values)


# ----------------------------------------------------------------------------
# Hand-worked cases
# ----------------------------------------------------------------------------

def self_check():
    # 16APSK, N = 1,786, P = 32, pilots off, A = 1,260: B = 1,284 > 1,280
    res = derive(1786, 0, 3, 0, 1260)
    assert (res["cb_last"], res["kprime"], res["known"], res["zc"]) == (1, 666, 0, 72), res
    assert res["e_list"] == [3476, 3476] and res["e_split"] == 2, res
    # B = 1,281: two blocks of (1,281 + 48) / 2 rounded up, one known bit
    assert segment(1281, True) == (2, 665, 1)
    # B = 1,392 and 2,513 (C = 2 and 3 under base graph 2)
    assert segment(1392, True) == (2, 720, 0)
    assert segment(2513, True) == (3, 862, 1)
    # Base graph 1 keeps one block up to 2,816 bits
    assert segment(2816, False) == (1, 2816, 0)
    assert segment(2817, False) == (2, 1433, 1)
    # 16APSK, N = 3,270, A = 2,490: C = 3, Zc = 88
    res = derive(3270, 0, 3, 0, 2490)
    assert (res["cb_last"], res["zc"]) == (2, 88), res
    # 100 A = 67 G at G = 6,000 keeps base graph 2 above A = 3,824
    assert derive(3048, 0, 1, 0, 4020)["bg2"] == 1
    assert derive(3048, 0, 1, 0, 4021)["bg2"] == 0
    # Uneven split: 1,001 symbols in 3 blocks give 333, 334, 334
    assert block_bits(1001, 2, 3) == [666, 668, 668]
    # pi/2-BPSK, N = 776 and 789, A = 293 under base graph 1: Zc = 15, F = 13
    # and E + F = 741 and 754, which take 52 and 53 columns
    assert derive(776, 0, 0, 0, 293)["bg2"] == 1
    assert derive(776, 0, 0, 0, 293, graph_2=False)["cols_tx"] == 52
    assert derive(789, 0, 0, 0, 293, graph_2=False) == "unsupported"
    # QPSK, P = 32, A = 6: K' = 30 and Zc = 5 need E_0 >= 40, which N = 68
    # gives and N = 64 (E_0 = 32) does not
    assert derive(64, 0, 1, 0, 6) == "unsupported"
    assert derive(68, 0, 1, 0, 6)["e"] == 40
    # pi/2-BPSK, A = 2,792 under base graph 1: K' = 2,816 and Zc = 128 need
    # E_0 >= 3,072, so 3,072 data symbols (N = 3,120) pass and 3,071 do not
    assert derive(3120, 0, 0, 0, 2792)["rate_margin"] == 0
    assert derive(3119, 0, 0, 0, 2792) == "unsupported"


# ----------------------------------------------------------------------------
# Vector set
# ----------------------------------------------------------------------------

def classes(case, res):
    """Coverage classes that one supported case falls in."""
    found = set()
    if res == "unsupported":
        return found
    graph = "bg2" if res["bg2"] else "bg1"
    blocks = res["cb_last"] + 1
    found.add(f"{graph} C={blocks}")
    if blocks > 1:
        found.add("known=0" if res["known"] == 0 else "known>0")
        found.add("even split" if res["e_split"] == blocks else "uneven split")
    return found


def random_case(rng):
    nsym = rng.choice([rng.randint(64, 4096), rng.randint(64, 400), rng.randint(3000, 4096)])
    pre = rng.randint(0, 3)
    modulation = rng.randint(0, 3)
    pilots = rng.randint(0, 1)
    a_bits = rng.choice([rng.randint(1, 4095), rng.randint(1, 300), rng.randint(250, 2800),
                         rng.randint(1256, A_MAX)])
    pay_slot = rng.choice([0, 0, 1, 2, 2, 3])
    return (nsym, pre, modulation, pilots, a_bits, pay_slot)


def long_case(rng, graph_2, blocks):
    """A long burst aimed at a block count under one base graph."""
    nsym = rng.randint(2500, 4096)
    modulation = rng.randint(1, 3) if graph_2 else 3
    kcb = KCB[graph_2]
    low = 1 if blocks == 1 else (blocks - 1) * (kcb - CRC_LEN)
    high = kcb if blocks == 1 else blocks * (kcb - CRC_LEN)
    a_bits = min(A_MAX, max(1, rng.randint(low, high) - CRC_LEN))
    return (nsym, rng.randint(0, 3), modulation, rng.randint(0, 1), a_bits, 2)


def rate_edge_cases():
    """The entries just below and just above the rate cap for several codes:
    the shortest burst whose block 0 meets K' + 2 Zc <= E_0 and the longest
    that misses it, with every other check passed."""
    codes = [(1, 6, 0, 0), (0, 100, 0, 0), (1, 150, 1, 0), (2, 292, 0, 0), (0, 293, 0, 0),
             (3, 1000, 1, 0), (1, 2792, 0, 0), (3, 3000, 0, 1), (3, 6000, 1, 1), (2, 9000, 0, 2)]
    cases = []
    for modulation, a_bits, pilots, pay_slot in codes:
        below = above = None
        for nsym in range(64, 4097):
            case = (nsym, 0, modulation, pilots, a_bits, pay_slot)
            free = derive(*case, rate_check=False)
            if free == "unsupported":
                continue
            if free["rate_margin"] < 0:
                below = case
            elif above is None:
                above = case
        if below is None or above is None:
            sys.exit(f"code_params: no rate edge for A = {a_bits}")
        cases += [below, above]
    return cases


def guard_cases():
    """Entries that the rate rule gives to base graph 2, spread over the
    column counts that base graph 1 would give them, on both sides of 52."""
    cases = []
    for a_bits, modulation in ((293, 0), (1259, 2), (3000, 1)):
        wanted = {36, 44, 51, 52, 53, 60, 68}
        for nsym in range(64, 4097):
            case = (nsym, 0, modulation, 0, a_bits, 0)
            natural = derive(*case)
            forced = derive(*case, graph_2=False, row_limit=None)
            if natural == "unsupported" or not natural["bg2"] or forced == "unsupported":
                continue
            if forced["cols_tx"] in wanted:
                wanted.discard(forced["cols_tx"])
                cases.append(case)
    forced = [derive(*case, graph_2=False, row_limit=None) for case in cases]
    if {LLR_ROWS, LLR_ROWS + 1} - {res["cols_tx"] for res in forced}:
        sys.exit("code_params: guard set misses the 52-column edge")
    if not any(res["cb_last"] > 0 and res["cols_tx"] <= LLR_ROWS for res in forced):
        sys.exit("code_params: guard set has no accepted segmented entry")
    return cases


REQUIRED = ([f"bg2 C={c}" for c in range(1, 10)] + [f"bg1 C={c}" for c in range(1, 7)] +
            ["known=0", "known>0", "even split", "uneven split"])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=600)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--guard", action="store_true",
                        help="write the entries of the LLR row rule, base graph 1 forced")
    args = parser.parse_args()
    self_check()
    rng = random.Random(args.seed)

    if args.guard:
        cases = guard_cases()
        with open(args.out, "w", encoding="ascii") as handle:
            handle.write("\n".join(vector_line(case, graph_2=False) for case in cases) + "\n")
        refused = sum(derive(*case, graph_2=False) == "unsupported" for case in cases)
        print(f"code_params: {len(cases)} descriptors with base graph 1 forced, "
              f"{refused} refused for their LLR rows")
        return

    # Edges: shortest and longest bursts, the base graph and Kb thresholds
    cases = [(64, 0, 1, 0, 1, 0), (64, 0, 0, 0, 8, 0), (4096, 3, 3, 1, 2792, 0),
             (4096, 0, 3, 1, 2793, 0), (1000, 3, 1, 0, 292, 0), (1000, 3, 1, 0, 293, 0),
             (1000, 0, 3, 0, 2000, 0), (128, 3, 0, 1, 1, 0), (240, 3, 0, 1, 8, 0),
             (1000, 1, 2, 1, 640, 0), (1000, 1, 2, 1, 537, 0), (1000, 1, 2, 1, 536, 0),
             (4096, 3, 0, 1, 3824, 0), (300, 0, 3, 1, 700, 0), (63, 0, 1, 0, 8, 0),
             (4097, 0, 1, 0, 8, 0), (8191, 0, 3, 0, A_MAX, 2),
             (1000, 1, 1, 0, 168, 0), (1000, 1, 1, 0, 169, 0), (1000, 1, 1, 0, 616, 0),
             (1000, 1, 1, 0, 617, 0)]
    # Segmentation edges: B at Kcb and one over, both graphs
    cases += [(2000, 0, 3, 0, 1256, 0), (2000, 0, 3, 0, 1257, 0),
              (1000, 0, 3, 0, 2792, 0), (1000, 0, 3, 0, 2793, 0),
              (1786, 0, 3, 0, 1260, 0), (3270, 0, 3, 0, 2490, 0)]
    # Rate 0.67 boundary above A = 3,824 (G = 6,000), and one where 100 A lies
    # within 67 of 67 G (QPSK, G = 2,002)
    cases += [(3048, 0, 1, 0, 4020, 0), (3048, 0, 1, 0, 4021, 0),
              (1049, 0, 1, 0, 1341, 0), (1049, 0, 1, 0, 1342, 0)]
    # Payload slot limits: A at the limit of each setting and one bit over
    for pay_slot, limit in SLOT_BYTES.items():
        for a_bits in (8 * limit, 8 * limit + 1):
            if a_bits <= A_MAX:
                cases.append((4096, 0, 3, 0, a_bits, pay_slot))
    cases += [(4096, 0, 3, 0, 4096, 1), (4096, 0, 3, 0, 4096, 2), (4096, 0, 3, 0, A_MAX, 2),
              (4096, 0, 3, 0, 10848, 2), (4096, 0, 3, 0, 10849, 2)]
    # Both sides of the rate cap
    cases += rate_edge_cases()

    seen = set()
    for case in cases:
        seen |= classes(case, derive(*case))
    # Aim at every block count of each graph until each one is met
    for graph_2, top in ((True, 9), (False, 6)):
        for blocks in range(1, top + 1):
            label = f"{'bg2' if graph_2 else 'bg1'} C={blocks}"
            for _ in range(4):
                for _ in range(2000):
                    case = long_case(rng, graph_2, blocks)
                    found = classes(case, derive(*case))
                    if label in found:
                        break
                seen |= found
                cases.append(case)
    while len(cases) < args.count:
        case = random_case(rng)
        seen |= classes(case, derive(*case))
        cases.append(case)

    missing = [name for name in REQUIRED if name not in seen]
    if missing:
        sys.exit(f"code_params: vector set misses {', '.join(missing)}")
    cases.sort(key=lambda case: case[5])
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(vector_line(case) for case in cases) + "\n")
    supported = sum(derive(*case) != "unsupported" for case in cases)
    multi = sum(derive(*case) != "unsupported" and derive(*case)["cb_last"] > 0
                for case in cases)
    print(f"code_params: {len(cases)} descriptors, {supported} supported, "
          f"{multi} with more than one block")


if __name__ == "__main__":
    main()
