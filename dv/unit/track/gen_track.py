#!/usr/bin/env python3
# ============================================================================
# gen_track.py : stimulus and expected values for the tracking testbench
# ============================================================================
"""Writes one text file of bursts for tb_track.

Line formats (all integers):
  C kp ki r1 r2 uw_thr
  B group nsym pre pilots mod data_syms drop_at drop_reason esn0_q78 uw_errors check
  then nsym lines "yi yq" and data_syms lines "si sq" (data symbols at 4096).
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import burst_model as bm  # noqa: E402

KP = 1800
KI = 24
R1 = 0.3969
R2 = 2.85 * 0.3969


def q14(value):
    return int(round(value * 16384))


def scenario(name, rng):
    """Yields keyword sets for make_burst plus test bookkeeping."""
    mods = [0, 1, 2, 3]
    if name == "esn0":
        for pre in (1, 3):
            for point, esn0 in enumerate(range(0, 16, 3)):
                for _ in range(6):
                    yield dict(group=(pre // 2) * 10 + point, nsym=1000, pre=pre, pilots=0,
                               mod=1, esn0=float(esn0), freq=rng.uniform(-3e-4, 3e-4))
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
    elif name == "rate":
        yield dict(group=0, nsym=4096, pre=3, pilots=0, mod=1, esn0=20.0, freq=1e-4, check=1)
    else:
        raise SystemExit(f"unknown scenario {name}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = [f"C {KP} {KI} {q14(R1)} {q14(R2)} 3"]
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
        for s in data:
            lines.append(f"{int(round(4096 * s.real))} {int(round(4096 * s.imag))}")
    Path(args.out).write_text("\n".join(lines) + "\nE\n")


if __name__ == "__main__":
    main()
