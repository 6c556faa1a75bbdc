#!/usr/bin/env python3
import argparse
import sys

import numpy as np

FS = 983.04e6
SCS = 30e3
NFFT = 32768            # FS / SCS
SUBCARRIERS = 3276      # 273 resource blocks of 12
CP = 2304               # normal cyclic prefix of 30 kHz, at this rate
FULL_SCALE = 32767
CARRIER_MHZ = {
    1: [0.0],
    2: [-50.0, 50.0],
    3: [-100.0, 0.0, 100.0],
    4: [-150.0, -50.0, 50.0, 150.0],
}
QAM_CYCLE = [256, 64, 16, 64]


def carrier_centres(count):
    """Carrier centre frequencies in Hz, placed on the subcarrier grid."""
    return [round(f * 1e6 / SCS) * SCS for f in CARRIER_MHZ[count]]


def occupied_band(centre):
    half = SUBCARRIERS / 2 * SCS
    return centre - half, centre + half


def qam(rng, order, count):
    side = int(round(np.sqrt(order)))
    levels = np.arange(side) * 2 - (side - 1)
    symbols = rng.choice(levels, count) + 1j * rng.choice(levels, count)
    return symbols / np.sqrt(2 * (side * side - 1) / 3)


def ofdm(carriers, samples, rng):
    symbol_len = NFFT + CP
    n_symbols = samples // symbol_len + 1
    centres = carrier_centres(carriers)
    out = []
    for _ in range(n_symbols):
        spectrum = np.zeros(NFFT, dtype=complex)
        for c, centre in enumerate(centres):
            first = int(round(centre / SCS)) - SUBCARRIERS // 2
            bins = (first + np.arange(SUBCARRIERS)) % NFFT
            spectrum[bins] = qam(rng, QAM_CYCLE[c % len(QAM_CYCLE)], SUBCARRIERS)
        body = np.fft.ifft(spectrum)
        out.append(np.concatenate([body[-CP:], body]))
    return np.concatenate(out)[:samples]


def in_band_mask(length, carriers):
    freqs = np.fft.fftfreq(length, 1.0 / FS)
    mask = np.zeros(length, dtype=bool)
    for centre in carrier_centres(carriers):
        low, high = occupied_band(centre)
        mask |= (freqs >= low) & (freqs <= high)
    return mask


def papr_db(x):
    power = np.abs(x) ** 2
    return 10 * np.log10(power.max() / power.mean())


def clip(x, target_db):
    limit = np.sqrt(np.mean(np.abs(x) ** 2)) * 10 ** (target_db / 20)
    mag = np.abs(x)
    scale = np.minimum(1.0, limit / np.maximum(mag, 1e-30))
    return x * scale


def clip_and_filter(x, carriers, target_db, rounds):
    """Clip to the target PAPR and remove the out-of-band part, several rounds,
    then clip once more so the final PAPR does not exceed the target."""
    mask = in_band_mask(len(x), carriers)
    for _ in range(rounds):
        spectrum = np.fft.fft(clip(x, target_db))
        spectrum[~mask] = 0
        x = np.fft.ifft(spectrum)
    return clip(x, target_db)


def quantize(x, peak_dbfs):
    peak = FULL_SCALE * 10 ** (peak_dbfs / 20)
    x = x * (peak / np.abs(x).max())
    iq = np.empty(2 * len(x), dtype=np.int64)
    iq[0::2] = np.round(x.real)
    iq[1::2] = np.round(x.imag)
    return np.clip(iq, -32768, 32767).astype("<i2")


def read_case(path):
    """Words after each key of a case file. '#' starts a comment, and the last
    line of a key counts, as in the C++ harness."""
    keys = {}
    with open(path) as f:
        for line in f:
            words = line.split("#", 1)[0].split()
            if words:
                keys[words[0]] = words[1:]
    return keys


def main(argv=None):
    parser = argparse.ArgumentParser(description="NR-like multi-carrier OFDM at 983.04 Msps, clipped and quantized to S16")
    parser.add_argument("--case", help="case file with carriers, seed, beats, papr_db and peak_dbfs")
    parser.add_argument("--carriers", type=int, default=1, choices=sorted(CARRIER_MHZ))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--samples", type=int, default=80000)
    parser.add_argument("--papr-db", type=float, default=8.0)
    parser.add_argument("--peak-dbfs", type=float, default=-1.0)
    parser.add_argument("--rounds", type=int, default=8)
    parser.add_argument("--text", action="store_true", help="write 'I Q' lines instead of binary S16")
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)

    if args.case:
        keys = read_case(args.case)
        get = lambda k, d: keys[k][0] if k in keys else d
        args.carriers = int(get("carriers", args.carriers))
        args.seed = int(get("seed", args.seed))
        args.samples = 2 * int(get("beats", args.samples // 2))
        args.papr_db = float(get("papr_db", args.papr_db))
        args.peak_dbfs = float(get("peak_dbfs", args.peak_dbfs))

    rng = np.random.default_rng(args.seed)
    x = ofdm(args.carriers, args.samples, rng)
    x = clip_and_filter(x, args.carriers, args.papr_db, args.rounds)
    iq = quantize(x, args.peak_dbfs)

    if args.text:
        np.savetxt(args.out, iq.reshape(-1, 2), fmt="%d")
    else:
        iq.tofile(args.out)

    z = iq[0::2].astype(float) + 1j * iq[1::2]
    rms_dbfs = 10 * np.log10(np.mean(np.abs(z) ** 2) / FULL_SCALE ** 2)
    print(f"{args.out}: {len(z)} samples, {args.carriers} carrier(s), seed {args.seed}, "
          f"PAPR {papr_db(z):.2f} dB, RMS {rms_dbfs:.2f} dBFS, "
          f"peak {20 * np.log10(np.abs(z).max() / FULL_SCALE):.2f} dBFS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
