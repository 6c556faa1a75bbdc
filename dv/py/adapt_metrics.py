#!/usr/bin/env python3
import argparse
import glob
import os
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


def load_block(rundir, block):
    stem = os.path.join(rundir, "block_%02d" % block)
    x = np.fromfile(stem + "_x.s16", dtype="<i2").astype(float)
    y = np.fromfile(stem + "_y.f64", dtype="<f8")
    return x[0::2] + 1j * x[1::2], y[0::2] + 1j * y[1::2]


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


def main(argv=None):
    parser = argparse.ArgumentParser(description="NMSE and ACPR of the amplifier output per capture block")
    parser.add_argument("rundir")
    parser.add_argument("--carriers", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=20, help="blocks the run must have")
    parser.add_argument("--nmse-max", type=float, default=-40.0)
    parser.add_argument("--acpr-gain", type=float, default=15.0, help="dB better than block 0")
    parser.add_argument("--acpr0", type=float, nargs=2, default=[-36.0, -29.0],
                        help="range of the uncorrected ACPR in dBc, the amplifier's operating point")
    args = parser.parse_args(argv)

    found = sorted(int(os.path.basename(p)[6:8]) for p in glob.glob(os.path.join(args.rundir, "block_*_x.s16")))
    table = read_table(args.rundir)
    name = os.path.basename(os.path.normpath(args.rundir))
    print("%s: %d carrier(s), ACPR in the adjacent %.2f MHz channel(s), NMSE over %d samples"
          % (name, args.carriers, CHANNEL_BW / 1e6, 32768 - 2 * EDGE))
    print("block  NMSE dB  ACPR dBc  gain dB  tau     delay      error dB  max|c|  norm")
    rows = []
    for block in found:
        x, y = load_block(args.rundir, block)
        nmse, tau = nmse_db(y, x)
        acpr = acpr_db(y, args.carriers)
        rows.append((block, nmse, acpr))
        gain = rows[0][2] - acpr if rows[0][0] == 0 else float("nan")
        extra = ""
        if block in table and block > 0:
            words = table[block]
            extra = "  %9.4f  %8.2f  %6.3f  %5.2f" % (float(words[6]), float(words[10]), float(words[12]),
                                                      float(words[11]))
        print("%5d  %7.2f  %8.2f  %7.2f  %+.3f%s" % (block, nmse, acpr, gain, tau, extra))
    if not rows or rows[0][0] != 0:
        print("%s: no block 0 window: FAIL" % name)
        return 1
    x, _ = load_block(args.rundir, 0)
    print("source ACPR (DPD input) %.2f dBc" % acpr_db(x, args.carriers))

    acpr0 = rows[0][2]
    ok = True
    if not args.acpr0[0] <= acpr0 <= args.acpr0[1]:
        print("uncorrected ACPR %.2f dBc is outside %.1f to %.1f dBc" % (acpr0, args.acpr0[0], args.acpr0[1]))
        ok = False
    met = [b for b, n, a in rows[1:] if n < args.nmse_max and acpr0 - a >= args.acpr_gain]
    last = rows[-1]
    complete = last[0] == args.blocks and len(rows) == args.blocks + 1
    last_ok = last[0] > 0 and last[1] < args.nmse_max and acpr0 - last[2] >= args.acpr_gain
    ok = ok and complete and last_ok
    print("%s: %d of %d blocks, both targets (NMSE below %.1f dB, ACPR %.1f dB better) first met in block %s, "
          "block %d at %.2f dB and %.2f dB better: %s"
          % (name, len(rows) - 1, args.blocks, args.nmse_max, args.acpr_gain, met[0] if met else "none",
             last[0], last[1], acpr0 - last[2], "PASS" if ok else "FAIL"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
