#!/usr/bin/env python3
import argparse
import sys

import numpy as np


def load(path):
    """Complex samples of an S16 file (.s16, interleaved I and Q), a float64 file
    (.f64, interleaved) or a text file of 'I Q' lines."""
    if path.endswith(".s16"):
        iq = np.fromfile(path, dtype="<i2").astype(float)
    elif path.endswith(".f64"):
        iq = np.fromfile(path, dtype="<f8")
    else:
        iq = np.loadtxt(path, ndmin=2).reshape(-1)
    return iq[0::2] + 1j * iq[1::2]


def nmse_db(measured, reference):
    err = np.sum(np.abs(measured - reference) ** 2)
    if err == 0:
        return -np.inf
    return 10 * np.log10(err / np.sum(np.abs(reference) ** 2))


def main(argv=None):
    parser = argparse.ArgumentParser(description="NMSE in dB of a measured sample file against a reference sample file")
    parser.add_argument("measured")
    parser.add_argument("reference")
    parser.add_argument("--skip", type=int, default=0, help="samples left out at the start")
    parser.add_argument("--max-db", type=float, help="exit 1 when the NMSE is above this")
    args = parser.parse_args(argv)

    measured = load(args.measured)
    reference = load(args.reference)
    n = min(len(measured), len(reference))
    if n <= args.skip:
        print("no samples to compare")
        return 1
    value = nmse_db(measured[args.skip:n], reference[args.skip:n])
    print(f"NMSE {value:.2f} dB over {n - args.skip} samples")
    if args.max_db is not None and value > args.max_db:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
