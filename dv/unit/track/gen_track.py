#!/usr/bin/env python3
# ============================================================================
# gen_track.py : stimulus and expected values for the tracking testbench
# ============================================================================
"""Writes one text file of bursts for tb_track.

Line formats (all integers):
  C kp ki r1 r2 uw_thr
  B group nsym pre pilots mod data_syms drop_at drop_reason esn0_q78 uw_errors check
  (drop_at -1 for none, -2 for a context with the drop reason and no stream)
  then nsym lines "yi yq" and data_syms lines "si sq" (data symbols at 4096),
  with four model LLRs appended to each data line in the chain scenario.
  L residual bound
  after a burst makes it a pull-in case: residual frequency and the bound of
  freq for its Es/N0 and preamble, both in 2^-16 cycle per symbol.
  F at delay extra rx
  after a burst flushes it: the flush starts delay cycles after input symbol
  at, or after the second to last data symbol leaves when at is the last
  symbol. The upstream sends extra more symbols and a drop beat unless the
  burst was complete, and the next rx bursts only offer contexts during the
  flush.
Es/N0 bias is judged per group with +bias=1, except for groups numbered 100
and above, which are only measured.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "gen"))
import burst_model as bm  # noqa: E402
from pbd_pilots_off_points import FLOAT_10PCT  # noqa: E402

KP = 1800
KI = 24

# Reset values of SH_LOOP_GAIN, the gains of the target measurements
RESET_KP = 0x0100
RESET_KI = 0x0001
R1 = 0.3969
R2 = 2.85 * 0.3969


# Pull-in sweep: residual frequency in fractions of the bound of freq, and
# bursts per fraction, alternating in sign. Every constellation runs at the
# 10% point of its P = 32 code of the pilots-off campaign, and 16APSK also at
# 15 dB, where a P = 32 estimate leaves the largest residual that it decodes
# with.
PULLIN_FRACTIONS = (0.25, 0.5, 0.75, 1.0, 1.25, 1.5)
PULLIN_BURSTS = 2
PULLIN_EXTRA = ((3, 15.0),)


def freq_bound(esn0, pre_len):
    """Bound of freq in 2^-16 for a preamble-only estimate, five standard
    deviations of the Cramer-Rao bound plus one step."""
    k = np.arange(pre_len)
    spread = np.sum((k - k.mean()) ** 2)
    return 5 * np.sqrt(1 / (8 * np.pi ** 2 * 10 ** (esn0 / 10) * spread)) * 65536 + 1


# The longer preambles start the acquisition schedule later, and their sweep
# runs 16APSK at 15 dB
PULLIN_LONG = ((1, 3, 15.0), (2, 3, 15.0), (3, 3, 15.0))


def pullin_points():
    points = [(0, code[0], esn0) for code, esn0 in sorted(FLOAT_10PCT.items()) if code[1] == 0]
    return points + [(0, mod, esn0) for mod, esn0 in PULLIN_EXTRA]


def q14(value):
    return int(round(value * 16384))


def model_llr(burst, sc, amp, r1, r2):
    """Max-log LLRs of the data symbols with the true channel phase and gain
    removed, in demapper output LSBs (0.25 nat at llr_scale 1.0)."""
    k = burst["data_pos"]
    y = (burst["yi"][k] + 1j * burst["yq"][k]) * np.exp(-1j * burst["theta"][k]) / amp
    sigma2 = 10 ** (-sc["esn0"] / 10)
    out = np.zeros((len(k), 4))
    for m, pos in enumerate(k):
        pts, qm = bm.constellation(sc["mod"], r1, r2, odd=bool(pos % 2))
        out[m, :qm] = 4.0 * bm.maxlog(y[m:m + 1], 1.0, sigma2, pts, qm)[0]
    return out


def scenario(name, rng):
    """Yields keyword sets for make_burst plus test bookkeeping."""
    mods = [0, 1, 2, 3]
    if name == "esn0":
        for pre in (1, 3):
            for point, esn0 in enumerate(range(0, 16, 3)):
                for _ in range(6):
                    yield dict(group=(pre // 2) * 10 + point, nsym=1000, pre=pre, pilots=0,
                               mod=1, esn0=float(esn0), freq=rng.uniform(-3e-4, 3e-4))
    elif name == "esn0_pilots":
        # Groups from 100 up (P = 32) are measured and listed, not judged
        for pre, base in ((1, 0), (3, 10), (0, 100)):
            for point, esn0 in enumerate(range(0, 16, 3)):
                for _ in range(12):
                    yield dict(group=base + point, nsym=1000, pre=pre, pilots=1, mod=1,
                               esn0=float(esn0), freq=rng.uniform(-3e-4, 3e-4))
    elif name == "mods":
        for pilots in (0, 1):
            for mod in mods:
                for esn0 in (12.0, 20.0):
                    fmax = 2e-3 if pilots else 3e-4
                    if mod >= 2:
                        esn0 += 6.0
                    yield dict(group=0, nsym=1000, pre=1, pilots=pilots, mod=mod, esn0=esn0,
                               freq=rng.uniform(-fmax, fmax), check=1)
    elif name == "pilots":
        for rem in range(64):
            d_len = 64 * int(rng.integers(0, 3)) + rem
            if d_len < 16:
                d_len += 64
            yield dict(group=0, nsym=32 + 16 + d_len, pre=0, pilots=1, mod=1, esn0=20.0,
                       freq=rng.uniform(-2e-3, 2e-3), check=1)
    elif name == "uw":
        for flips in range(0, 8):
            yield dict(group=0, nsym=300, pre=1, pilots=0, mod=1, esn0=25.0,
                       freq=rng.uniform(-3e-4, 3e-4), uw_flips=flips, check=1)
    elif name == "drop":
        for drop_at in (40, 200, 700, 985, -1):
            yield dict(group=0, nsym=1000, pre=1, pilots=1, mod=1, esn0=20.0,
                       freq=rng.uniform(-1e-3, 1e-3), drop_at=drop_at, check=1)
    elif name == "overlap":
        # A drop in or just after the preamble of a slot taken while the
        # slot before still runs its loop. Drop position -2 is a context
        # that carries a reason and has no stream.
        for drop_at in (0, 1, 17, 40, 63, 64, 100, -2):
            for dropped in (0, 1):
                yield dict(group=0, nsym=200, pre=1, pilots=1, mod=1, esn0=20.0,
                           freq=rng.uniform(-1e-3, 1e-3), drop_at=drop_at if dropped else -1,
                           check=1)
        yield dict(group=0, nsym=300, pre=1, pilots=1, mod=1, esn0=20.0,
                   freq=rng.uniform(-1e-3, 1e-3), check=1)
    elif name == "flush":
        # Flushes in every phase of a slot: before and after the preamble
        # estimate, mid data, and at each cycle after the last input symbol
        cases = [(at, delay) for at in (0, 5, 16, 31, 32, 33, 40, 60, 64, 70, 95)
                 for delay in (0, 3)]
        cases += [(-1, delay) for delay in range(0, 120)]
        for number, (at, delay) in enumerate(cases):
            nsym = 32 + 16 + 64 + int(rng.integers(0, 40))
            normal = dict(group=0, nsym=nsym, pre=0, pilots=1, mod=1, esn0=20.0,
                          freq=rng.uniform(-1e-3, 1e-3), check=1)
            yield normal
            rx = number % 3
            yield dict(normal, flush=(nsym - 1 if at < 0 else at, delay,
                                      int(rng.integers(0, 3)), rx))
            for _ in range(rx):
                yield dict(normal, nsym=64)
        yield dict(group=0, nsym=300, pre=1, pilots=1, mod=1, esn0=20.0,
                   freq=rng.uniform(-1e-3, 1e-3), check=1)
    elif name == "chain":
        for pilots in (0, 1):
            for mod in mods:
                for _ in range(2):
                    fmax = 1e-3 if pilots else 3e-4
                    yield dict(group=0, nsym=600, pre=1, pilots=pilots, mod=mod,
                               esn0=20.0 if mod < 2 else 26.0,
                               freq=rng.uniform(-fmax, fmax), check=1)
    elif name in ("apsk", "apsk_dd"):
        # 16APSK behind a preamble-only frequency estimate, both signs of residual
        pilots = int(name == "apsk")
        for n in range(8):
            sign = 1 if n % 2 else -1
            yield dict(group=0, nsym=1000, pre=1, pilots=pilots, mod=3, esn0=20.0,
                       freq=sign * rng.uniform(1e-4, 3e-4 if pilots else 1e-4), check=1)
    elif name in ("pullin", "pullin_long"):
        for pre, mod, esn0 in (pullin_points() if name == "pullin" else PULLIN_LONG):
            bound = freq_bound(esn0, 32 * (pre + 1))
            for fraction in PULLIN_FRACTIONS:
                for n in range(PULLIN_BURSTS):
                    residual = (1 if n % 2 else -1) * fraction * bound
                    yield dict(group=100 + mod, nsym=1000, pre=pre, pilots=0, mod=mod, esn0=esn0,
                               freq=residual / 65536, pullin=(int(round(residual)), int(round(bound))))
    elif name == "rate":
        yield dict(group=0, nsym=4096, pre=3, pilots=0, mod=1, esn0=20.0, freq=1e-4, check=1)
    elif name == "rate_pilots":
        yield dict(group=0, nsym=4096, pre=3, pilots=1, mod=1, esn0=20.0, freq=1e-3, check=1)
    else:
        raise SystemExit(f"unknown scenario {name}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    kp, ki = (RESET_KP, RESET_KI) if args.scenario.startswith(("apsk", "pullin")) else (KP, KI)
    lines = [f"C {kp} {ki} {q14(R1)} {q14(R2)} 3"]
    for sc in scenario(args.scenario, rng):
        r1 = q14(R1) / 16384
        r2 = q14(R2) / 16384
        amp = rng.uniform(3000, 8000)
        burst = bm.make_burst(rng, sc["nsym"], sc["pre"], sc["pilots"], sc["mod"], sc["esn0"],
                              amp, sc["freq"], rng.uniform(-np.pi, np.pi), 0.002, r1, r2,
                              sc.get("uw_flips", 0))
        data = burst["data"]
        drop_at = sc.get("drop_at", -1)
        lines.append(f"B {sc['group']} {sc['nsym']} {sc['pre']} {sc['pilots']} {sc['mod']} "
                     f"{len(data)} {drop_at} 7 {int(round(sc['esn0'] * 256))} "
                     f"{burst['uw_flips']} {sc.get('check', 0)}")
        for yi, yq in zip(burst["yi"], burst["yq"]):
            lines.append(f"{yi} {yq}")
        if args.scenario == "chain":
            llr = model_llr(burst, sc, amp, r1, r2)
        for m, s in enumerate(data):
            line = f"{int(round(4096 * s.real))} {int(round(4096 * s.imag))}"
            if args.scenario == "chain":
                line += " " + " ".join(f"{v:.3f}" for v in llr[m])
            lines.append(line)
        if "pullin" in sc:
            lines.append("L " + " ".join(str(v) for v in sc["pullin"]))
        if "flush" in sc:
            lines.append("F " + " ".join(str(v) for v in sc["flush"]))
    Path(args.out).write_text("\n".join(lines) + "\nE\n")


if __name__ == "__main__":
    main()
