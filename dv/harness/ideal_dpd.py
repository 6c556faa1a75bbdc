#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "py"))

import adp_proto  # noqa: E402
from ofdm import read_case  # noqa: E402

TAPS = adp_proto.TAPS
ORDERS = adp_proto.ORDERS
ALIGNED = TAPS * ORDERS
TERMS = adp_proto.NTERMS
GUARD = 64
TAUS = np.linspace(-0.1, 0.1, 41)


# AMPLIFIER of the case, the harness's Wiener-Hammerstein model with its drift
class Amplifier:
    def __init__(self, keys):
        self.level = float(keys.get("pa_level_dbfs", ["-16"])[0])
        self.pa = dict(adp_proto.PA,
                       backoff_db=float(keys.get("pa_backoff_db", ["9"])[0]),
                       smoothness=float(keys.get("pa_smoothness", ["2"])[0]),
                       ampm_deg=float(keys.get("pa_ampm_deg", ["30"])[0]))

    def run(self, u, knee_db, ampm_deg):
        return adp_proto.amplifier(u, self.pa, self.level, knee_db, ampm_deg)


def order_groups(cross):
    groups = {k: [7 * m + k for m in range(TAPS)] for k in range(ORDERS)}
    if cross:
        for k in range(1, 4):
            groups[k] += [ALIGNED + 4 * (k - 1) + j for j in range(4)]
    return groups


# LEAST SQUARES
# The amplifier output is aligned by a fractional delay and a complex gain,
# both fitted, and the error x - y / G is solved for on the basis, as the
# engine's direct learning does. The iterations approach the coefficients
# whose error is orthogonal to the basis (ridge 0), or the Tikhonov solution
# with the ridge given as a fraction of the mean basis power.
def aligned_error(x, y):
    n = len(y)
    spectrum = np.fft.fft(y)
    f = np.fft.fftfreq(n)
    best = None
    for tau in TAUS:
        ys = np.fft.ifft(spectrum * np.exp(2j * np.pi * f * tau))[GUARD:n - GUARD]
        g = np.vdot(x, ys) / np.vdot(x, x)
        e = x - ys / g
        p = np.vdot(e, e).real
        if best is None or p < best[0]:
            best = (p, tau, e)
    return best


def solve(x, b, amp, knee_db, ampm_deg, ridge, iterations):
    inner = b[GUARD:len(x) - GUARD]
    xi = x[GUARD:len(x) - GUARD]
    gram = inner.conj().T @ inner
    lam = ridge * np.trace(gram).real / gram.shape[0]
    c = np.zeros(b.shape[1], complex)
    for _ in range(iterations):
        _, _, e = aligned_error(xi, amp.run(x + b @ c, knee_db, ampm_deg))
        target = inner.conj().T @ (e + inner @ c)
        c = np.linalg.solve(gram + lam * np.eye(gram.shape[0]), target)
    p, tau, _ = aligned_error(xi, amp.run(x + b @ c, knee_db, ampm_deg))
    return c, 10 * np.log10(p / np.vdot(xi, xi).real), tau


def engine_coefs(rundir, blocks):
    path = os.path.join(rundir, "coefs.txt")
    if not os.path.exists(path):
        raise SystemExit("ideal: %s is missing, so the engine cannot be compared" % path)
    out = {}
    with open(path) as f:
        for line in f:
            if line.startswith("#"):
                continue
            blk, _, term, re, im = (int(v) for v in line.split())
            if blk in blocks:
                out.setdefault(blk, np.zeros(TERMS, complex))[term] = (re + 1j * im) / 65536.0
    missing = [b for b in blocks if b not in out]
    if missing:
        raise SystemExit("ideal: blocks %s are not in %s" % (missing, path))
    return out


def slope(points):
    if len(points) < 2:
        return None
    b = np.array([p[0] for p in points], float)
    n = np.array([p[1] for p in points])
    return 100.0 * np.polyfit(b, n, 1)[0]


def row(label, values):
    return "  %-42s %9.3f  %s" % (label, sum(values), " ".join("%8.3f" % v for v in values))


def main(argv=None):
    parser = argparse.ArgumentParser(description="least-squares predistorter of the datapath basis on the "
                                                 "drifting amplifier of a long-run case")
    parser.add_argument("--case", required=True)
    parser.add_argument("--input", required=True)
    parser.add_argument("--rundir", help="long-run folder whose coefs.txt gives the engine's coefficients")
    parser.add_argument("--blocks", default="20,250,375,500")
    parser.add_argument("--ridges", default="0,1e-4,1e-3,1e-2")
    parser.add_argument("--samples", type=int, default=16384)
    parser.add_argument("--offset", type=int, default=100000)
    parser.add_argument("--iterations", type=int, default=6)
    args = parser.parse_args(argv)

    keys = read_case(args.case)
    total = int(keys.get("blocks", ["500"])[0])
    knee_full = float(keys.get("pa_drift_knee_db", ["0"])[0])
    ampm_full = float(keys.get("pa_drift_ampm_deg", ["0"])[0])
    shifts = [int(s) for s in keys["shift"]]
    cross = int(keys.get("cross", ["1"])[0]) != 0
    iq = np.fromfile(args.input, dtype="<i2").astype(float)
    if len(iq) < 2 * (args.offset + args.samples):
        raise SystemExit("ideal: %s holds too few samples" % args.input)
    z = iq[0::2] + 1j * iq[1::2]
    x = z[args.offset:args.offset + args.samples]
    amp = Amplifier(keys)
    blocks = [int(b) for b in args.blocks.split(",")]
    ridges = [float(r) for r in args.ridges.split(",")]
    groups = order_groups(cross)
    eng = engine_coefs(args.rundir, blocks) if args.rundir else {}
    b = adp_proto.basis(x, shifts, cross)

    name = os.path.basename(args.case).rsplit(".", 1)[0]
    print("%s: %d samples from %d, squared norm of the coefficients, total and per order 0 to 6 "
          "(taps and cross terms of the order)" % (name, args.samples, args.offset))
    trends = {r: [] for r in ridges}
    engine_trend = []
    for blk in blocks:
        f = min(1.0, blk / total)
        print("block %d: knee %+.3f dB, AM/PM %+.3f deg" % (blk, f * knee_full, f * ampm_full))
        ce = eng.get(blk)
        pe = None
        if ce is not None:
            pe = [float(np.sum(np.abs(ce[groups[k]]) ** 2)) for k in range(ORDERS)]
            print(row("engine", pe))
            if blk > total // 2:
                engine_trend.append((blk, sum(pe)))
        for ridge in ridges:
            c, nmse, tau = solve(x, b, amp, f * knee_full, f * ampm_full, ridge, args.iterations)
            per = [float(np.sum(np.abs(c[groups[k]]) ** 2)) for k in range(ORDERS)]
            print(row("ridge %g, NMSE %.2f dB, tau %+.3f" % (ridge, nmse, tau), per))
            if pe is not None:
                print(row("  engine excess over it", [a - i for a, i in zip(pe, per)]))
            if blk >= total // 2:
                trends[ridge].append((blk, sum(per)))
    for ridge in ridges:
        s = slope(trends[ridge])
        if s is not None:
            first, last = trends[ridge][0], trends[ridge][-1]
            print("%s: ridge %g, squared norm %.3f at block %d and %.3f at block %d (%+.1f%%), %+.3f per 100 "
                  "blocks" % (name, ridge, first[1], first[0], last[1], last[0],
                              100.0 * (last[1] / first[1] - 1.0), s))
    return 0


if __name__ == "__main__":
    sys.exit(main())
