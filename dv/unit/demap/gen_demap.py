#!/usr/bin/env python3
# ============================================================================
# gen_demap.py : demapper stimulus and exact max-log LLRs
# ============================================================================
"""Writes one text file of slots for tb_demap.

Line formats (all integers unless noted):
  C r1 r2 llr_scale
  S mod nvar data_syms pre pilots
  then data_syms lines "yi yq l0 l1 l2 l3" with the expected LLRs as reals in
  output LSBs (0.25 nat at llr_scale 1.0), unsaturated.
  F at delay extra rx
  after a slot flushes it: the flush starts delay cycles after input symbol
  at (-1 is before the first). The upstream sends extra more symbols and a
  drop beat unless the slot was complete, and the next rx slots only offer
  contexts during the flush.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "track"))
import burst_model as bm  # noqa: E402

AMP = 4096
LSB_PER_NAT = 4.0


def slot_lines(rng, mod, esn0, pilots, pre, nsym, r1, r2, llr_scale):
    kind, _, _ = bm.layout(nsym, pre, pilots)
    data_pos = np.nonzero(kind == 0)[0]
    sigma2 = 10 ** (-esn0 / 10)
    nvar_q = int(round(sigma2 * 16384))
    nvar = nvar_q / 16384
    lines = [f"S {mod} {nvar_q} {len(data_pos)} {pre} {pilots}"]
    for k in data_pos:
        pts, qm = bm.constellation(mod, r1, r2, odd=bool(k % 2))
        s = pts[rng.integers(0, len(pts))]
        y = AMP * (s + np.sqrt(sigma2 / 2) * (rng.normal() + 1j * rng.normal()))
        yi = int(np.clip(np.round(y.real), -32768, 32767))
        yq = int(np.clip(np.round(y.imag), -32768, 32767))
        llr = bm.maxlog(np.array([yi + 1j * yq]), AMP, nvar * AMP * AMP, pts, qm)[0]
        llr = llr * LSB_PER_NAT * llr_scale / 256
        vals = list(llr) + [0.0] * (4 - qm)
        lines.append(f"{yi} {yq} " + " ".join(f"{v:.4f}" for v in vals))
    return lines, len(data_pos)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--llr-scale", type=int, default=256)
    parser.add_argument("--scenario", choices=("llr", "flush"), default="llr")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    r1q = int(round(0.3969 * 16384))
    r2q = int(round(2.85 * 0.3969 * 16384))
    r1, r2 = r1q / 16384, r2q / 16384
    lines = [f"C {r1q} {r2q} {args.llr_scale}"]
    if args.scenario == "llr":
        for mod in range(4):
            for esn0 in (0.0, 5.0, 10.0, 15.0):
                for pilots in (0, 1):
                    pre = int(rng.integers(0, 4))
                    nsym = int(rng.integers(200, 400))
                    lines += slot_lines(rng, mod, esn0, pilots, pre, nsym, r1, r2,
                                        args.llr_scale)[0]
    else:
        # Flushes before the first symbol (at -1), mid stream, and at each
        # cycle after the last symbol (at = data symbols - 1)
        cases = [(-1, delay) for delay in range(0, 8)]
        cases += [(at, delay) for at in (0, 1, 5, 20) for delay in (0, 1, 2, 5)]
        cases += [(None, delay) for delay in range(0, 25)]
        for number, (at, delay) in enumerate(cases):
            mod = number % 4
            nsym = int(rng.integers(100, 160))
            lines += slot_lines(rng, mod, 10.0, 1, 0, nsym, r1, r2, args.llr_scale)[0]
            slot, data_syms = slot_lines(rng, mod, 10.0, 1, 0, nsym, r1, r2, args.llr_scale)
            rx = number % 3
            lines += slot
            lines.append(f"F {data_syms - 1 if at is None else at} {delay} "
                         f"{int(rng.integers(0, 3))} {rx}")
            for _ in range(rx):
                lines += slot_lines(rng, mod, 10.0, 1, 0, 80, r1, r2, args.llr_scale)[0]
        lines += slot_lines(rng, 3, 15.0, 1, 1, 300, r1, r2, args.llr_scale)[0]
    Path(args.out).write_text("\n".join(lines) + "\nE\n")


if __name__ == "__main__":
    main()
