#!/usr/bin/env python3
import argparse
import glob
import os
import re
import sys

# The dot products are short, and threads only add overhead on a busy machine.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402
from scipy.signal import welch  # noqa: E402

from ofdm import FS, SCS, SUBCARRIERS, carrier_centres  # noqa: E402

CHANNEL_BW = SUBCARRIERS * SCS      # 98.28 MHz
CHANNEL_SPACING = 100e6
EDGE = 64                           # samples left out of the NMSE at each end
SEGMENT = 4096


def find_blocks(rundir):
    blocks = {}
    for path in glob.glob(os.path.join(rundir, "block_*_x.s16")):
        match = re.fullmatch(r"block_(\d+)_x\.s16", os.path.basename(path))
        if match:
            blocks[int(match.group(1))] = path[:-len("_x.s16")]
    return blocks


def load_block(stem):
    """DPD input, amplifier output and, when the run wrote it, the output without predistortion."""
    x = np.fromfile(stem + "_x.s16", dtype="<i2").astype(float)
    y = np.fromfile(stem + "_y.f64", dtype="<f8")
    y0 = None
    if os.path.exists(stem + "_y0.f64"):
        y0 = np.fromfile(stem + "_y0.f64", dtype="<f8")
        y0 = y0[0::2] + 1j * y0[1::2]
    return x[0::2] + 1j * x[1::2], y[0::2] + 1j * y[1::2], y0


def nmse_db(y, x):
    """min over complex g and |tau| <= 1 of sum |y - g x(n - tau)|^2 / sum |g x(n - tau)|^2,
    with x delayed in the frequency domain (circular)."""
    inner = slice(EDGE, len(x) - EDGE)
    spectrum = np.fft.fft(x)
    freq = np.fft.fftfreq(len(x))

    def ratio(tau):
        xd = np.fft.ifft(spectrum * np.exp(-2j * np.pi * freq * tau))[inner]
        g = np.vdot(xd, y[inner]) / np.vdot(xd, xd)
        return np.sum(np.abs(y[inner] - g * xd) ** 2) / np.sum(np.abs(g * xd) ** 2)

    low, high = -1.0, 1.0
    for _ in range(32):
        a = high - (high - low) * 0.618034
        b = low + (high - low) * 0.618034
        if ratio(a) < ratio(b):
            high = b
        else:
            low = a
    tau = (low + high) / 2
    return 10 * np.log10(ratio(tau)), tau


def acpr_db(y, carriers):
    """Worse adjacent channel 100 MHz beyond the outer carriers, against the mean carrier power."""
    freqs, psd = welch(y, fs=FS, window="hann", nperseg=SEGMENT, noverlap=SEGMENT // 2,
                       detrend=False, return_onesided=False, scaling="spectrum")

    def band(centre):
        return np.sum(psd[np.abs(freqs - centre) <= CHANNEL_BW / 2])

    centres = carrier_centres(carriers)
    carrier = np.mean([band(c) for c in centres])
    lower = band(min(centres) - CHANNEL_SPACING)
    upper = band(max(centres) + CHANNEL_SPACING)
    return 10 * np.log10(max(lower, upper) / carrier)


def read_table(rundir):
    rows = {}
    path = os.path.join(rundir, "blocks.txt")
    if os.path.exists(path):
        for line in open(path):
            if line.startswith("#") or not line.strip():
                continue
            words = line.split()
            rows[int(words[0])] = words
    return rows


def norm_trend(table, blocks):
    """Least-squares slope of COEF_NORM per 100 blocks over the second half, with its standard error."""
    half = [(b, float(table[b][11])) for b in sorted(table) if blocks // 2 < b <= blocks]
    if len(half) < 3:
        return None
    b = np.array([h[0] for h in half], float)
    n = np.array([h[1] for h in half])
    fit, cov = np.polyfit(b, n, 1, cov=True)
    return 100.0 * fit[0], 100.0 * np.sqrt(cov[0, 0]), len(half)


def main(argv=None):
    parser = argparse.ArgumentParser(description="NMSE and ACPR of the amplifier output per capture block")
    parser.add_argument("rundir")
    parser.add_argument("--carriers", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=20, help="blocks the run must have")
    parser.add_argument("--nmse-max", type=float, default=-40.0)
    parser.add_argument("--acpr-gain", type=float, default=15.0, help="dB better than block 0")
    parser.add_argument("--acpr0", type=float, nargs=2, default=[-36.0, -29.0],
                        help="range of the uncorrected ACPR in dBc, the amplifier's operating point")
    parser.add_argument("--every-from", type=int,
                        help="every block from this one on must meet both targets, against the ACPR without "
                             "predistortion of its own window, and the second half's COEF_NORM must not rise")
    parser.add_argument("--print-every", type=int, default=1, help="rows printed, besides misses and the ends")
    args = parser.parse_args(argv)

    found = find_blocks(args.rundir)
    table = read_table(args.rundir)
    name = os.path.basename(os.path.normpath(args.rundir))
    long_run = args.every_from is not None
    print("%s: %d carrier(s), ACPR in the adjacent %.2f MHz channel(s), NMSE over %d samples"
          % (name, args.carriers, CHANNEL_BW / 1e6, 32768 - 2 * EDGE))
    print("block  NMSE dB  ACPR dBc  gain dB  tau     delay      error dB  max|c|  norm   ACPR without DPD")
    rows = []
    misses = []
    for block in sorted(found):
        x, y, y0 = load_block(found[block])
        nmse, tau = nmse_db(y, x)
        acpr = acpr_db(y, args.carriers)
        acpr_off = acpr_db(y0, args.carriers) if y0 is not None else float("nan")
        rows.append((block, nmse, acpr, acpr_off))
        if long_run:
            gain = acpr_off - acpr
        else:
            gain = rows[0][2] - acpr if rows[0][0] == 0 else float("nan")
        miss = long_run and block >= args.every_from and not (nmse < args.nmse_max and gain >= args.acpr_gain)
        if miss:
            misses.append(block)
        extra = ""
        if block in table and block > 0:
            words = table[block]
            extra = "  %9.4f  %8.2f  %6.3f  %5.2f" % (float(words[6]), float(words[10]), float(words[12]),
                                                      float(words[11]))
        else:
            extra = " " * 36
        if miss or block <= 3 or block % args.print_every == 0 or block == max(found):
            print("%5d  %7.2f  %8.2f  %7.2f  %+.3f%s  %8.2f%s"
                  % (block, nmse, acpr, gain, tau, extra, acpr_off, "  MISS" if miss else ""))
    if not rows or rows[0][0] != 0:
        print("%s: no block 0 window: FAIL" % name)
        return 1
    x, _, _ = load_block(found[0])
    print("source ACPR (DPD input) %.2f dBc" % acpr_db(x, args.carriers))

    acpr0 = rows[0][2]
    ok = True
    if not args.acpr0[0] <= acpr0 <= args.acpr0[1]:
        print("uncorrected ACPR %.2f dBc is outside %.1f to %.1f dBc" % (acpr0, args.acpr0[0], args.acpr0[1]))
        ok = False
    met = [b for b, n, a, _ in rows[1:] if n < args.nmse_max and acpr0 - a >= args.acpr_gain]
    last = rows[-1]
    complete = last[0] == args.blocks and len(rows) == args.blocks + 1
    last_ok = last[0] > 0 and last[1] < args.nmse_max and acpr0 - last[2] >= args.acpr_gain
    base_ok = ok and complete
    ok = base_ok and last_ok
    if not long_run:
        print("%s: %d of %d blocks, both targets (NMSE below %.1f dB, ACPR %.1f dB better) first met in block %s, "
              "block %d at %.2f dB and %.2f dB better: %s"
              % (name, len(rows) - 1, args.blocks, args.nmse_max, args.acpr_gain, met[0] if met else "none",
                 last[0], last[1], acpr0 - last[2], "PASS" if ok else "FAIL"))
        return 0 if ok else 1

    # every block from every_from on, and the trend of the norm
    judged = [r for r in rows if r[0] >= args.every_from]
    worst_nmse = max(r[1] for r in judged) if judged else float("nan")
    worst_gain = min(r[3] - r[2] for r in judged) if judged else float("nan")
    print("%s: blocks %d to %d, worst NMSE %.2f dB, smallest ACPR gain over the same window without "
          "predistortion %.2f dB, %d block(s) missing a target%s"
          % (name, args.every_from, last[0], worst_nmse, worst_gain, len(misses),
             (": " + " ".join(str(b) for b in misses[:20])) if misses else ""))
    trend = norm_trend(table, args.blocks)
    half, end = args.blocks // 2, args.blocks
    if trend is None or half not in table or end not in table:
        print("%s: COEF_NORM of the second half is not in blocks.txt: FAIL" % name)
        return 1
    slope, err, count = trend
    rising = slope > 2.0 * err
    peak = max(float(table[b][11]) for b in table if b > 0)
    print("%s: COEF_NORM %.2f at block %d and %.2f at block %d, largest %.2f, second-half slope %+.3f per 100 "
          "blocks (standard error %.3f, %d blocks): %s"
          % (name, float(table[half][11]), half, float(table[end][11]), end, peak, slope, err, count,
             "rising" if rising else "no upward trend"))
    ok = base_ok and bool(judged) and not misses and not rising
    print("%s: %d of %d blocks, both targets in every block from %d on and no upward trend of the norm: %s"
          % (name, len(rows) - 1, args.blocks, args.every_from, "PASS" if ok else "FAIL"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
