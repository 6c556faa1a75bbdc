#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy.signal import welch

from nmse import load
from ofdm import FS, SCS, SUBCARRIERS, carrier_centres

CHANNEL_SPACING = 100e6


def band_power(freqs, psd, low, high):
    sel = (freqs >= low) & (freqs <= high)
    return np.sum(psd[sel])


def aclr(x, carriers, nperseg=8192):
    freqs, psd = welch(x, fs=FS, nperseg=nperseg, return_onesided=False, scaling="spectrum")
    order = np.argsort(freqs)
    freqs, psd = freqs[order], psd[order]
    half = SUBCARRIERS / 2 * SCS
    centres = carrier_centres(carriers)
    main = np.mean([band_power(freqs, psd, c - half, c + half) for c in centres])
    result = {}
    for side, edge in (("lower", min(centres)), ("upper", max(centres))):
        sign = -1 if side == "lower" else 1
        adjacent = edge + sign * CHANNEL_SPACING
        result[side] = 10 * np.log10(band_power(freqs, psd, adjacent - half, adjacent + half) / main)
    return result


def main(argv=None):
    parser = argparse.ArgumentParser(description="ACLR of a sample file with the carrier layout of ofdm.py")
    parser.add_argument("samples")
    parser.add_argument("--carriers", type=int, default=1)
    parser.add_argument("--skip", type=int, default=0)
    args = parser.parse_args(argv)

    x = load(args.samples)[args.skip:]
    result = aclr(x, args.carriers)
    print(f"ACLR lower {result['lower']:.1f} dBc, upper {result['upper']:.1f} dBc")
    return 0


if __name__ == "__main__":
    sys.exit(main())
