#!/usr/bin/env python3

import argparse
import sys
import time

import numpy as np

# SAMPLE RATE AND CARRIERS
FS = 983.04e6
SCS = 30e3
NFFT = 32768
NCP = 2304
NSC = 3276                                  # 273 resource blocks
CARRIER_BW = NSC * SCS                      # 98.28 MHz
CENTRES = {1: [0.0], 4: [-150e6, -50e6, 50e6, 150e6]}
PAPR_DB = 8.0
LEVEL_DBFS = -16.0                          # input RMS

# BASIS (doc/spec.rst)
ORDERS = 7
TAPS = 5
HEADROOM = [0, 1, 1, 2, 2, 3]
CROSS_L = [-2, -1, 1, 2]
NTERMS = 47

# CAPTURE AND ALIGNMENT
CAP_LEN = 4096
CORR_START = 1024                           # correlation window
CORR_LEN = 2048
LAG_MAX = 256
FINE_MAX = 258
USE_START = 512                             # LMS and pre-pass range
USE_LEN = 3072
FARROW_TAPS = 8
FARROW_ORDER = 4
FARROW_FRAC = 16
FARROW_FIRST = -3                           # tap offsets -3 .. +4
BAND_EDGE = 200e6 / FS                      # 400 MHz occupied band


# SOURCE

def ofdm(carriers, symbols, rng, papr_db=PAPR_DB, iterations=8):
    """NR-like OFDM at 30 kHz spacing, 16-QAM, clipped and filtered to papr_db."""
    parts = []
    for _ in range(symbols):
        spectrum = np.zeros(NFFT, complex)
        for centre in CENTRES[carriers]:
            first = int(round(centre / SCS)) - NSC // 2
            bins = np.arange(first, first + NSC) % NFFT
            levels = rng.integers(0, 4, (2, NSC)) * 2 - 3
            spectrum[bins] = levels[0] + 1j * levels[1]
        symbol = np.fft.ifft(spectrum)
        parts.append(np.concatenate([symbol[-NCP:], symbol]))
    x = np.concatenate(parts)
    freq = np.fft.fftfreq(len(x), 1 / FS)
    inband = np.zeros(len(x), bool)
    for centre in CENTRES[carriers]:
        inband |= np.abs(freq - centre) <= CARRIER_BW / 2

    # Clip and filter
    for _ in range(iterations):
        limit = np.sqrt(np.mean(np.abs(x) ** 2)) * 10 ** (papr_db / 20)
        over = np.abs(x) > limit
        x[over] *= limit / np.abs(x[over])
        spectrum = np.fft.fft(x)
        spectrum[~inband] = 0
        x = np.fft.ifft(spectrum)
    return x / np.sqrt(np.mean(np.abs(x) ** 2))


def to_int16(x, level_dbfs=LEVEL_DBFS):
    scaled = x * 10 ** (level_dbfs / 20) * 2 ** 15
    re = np.clip(np.round(scaled.real), -32768, 32767)
    im = np.clip(np.round(scaled.imag), -32768, 32767)
    return re + 1j * im


# DATAPATH POLYNOMIAL (double-precision model of doc/spec.rst)

def choose_shifts(peak_r):
    """Largest s_k that keeps r^k 2^(s_k - h_k) below 1.9 at the input peak."""
    shifts = []
    for k in range(1, 7):
        s = int(np.floor(np.log2(1.9 / peak_r ** k))) + HEADROOM[k - 1]
        shifts.append(min(max(s, 0), 15))
    return shifts


def order_scale(shifts):
    """sigma_k = 2^(s_k - h_k - 2), sigma_0 = 1."""
    return np.array([1.0] + [2.0 ** (shifts[k - 1] - HEADROOM[k - 1] - 2)
                             for k in range(1, 7)])


def delayed(v, m):
    if m == 0:
        return v.copy()
    return np.concatenate([np.zeros(m, v.dtype), v[:-m]])


def tap0_basis(x, shifts):
    """B_k(n) = x r^k sigma_k for k = 0..6, x in integer units."""
    r = np.abs(x) / 2 ** 15
    sigma = order_scale(shifts)
    return np.stack([x * r ** k * sigma[k] for k in range(ORDERS)], 1)


def basis(x, shifts, cross=True):
    """Full basis in coefficient order, N x 47 (or N x 35)."""
    b0 = tap0_basis(x, shifts)
    cols = [delayed(b0[:, k], m) for m in range(TAPS) for k in range(ORDERS)]
    if cross:
        r = np.abs(x) / 2 ** 15
        sigma = order_scale(shifts)
        centre = delayed(x, 2)
        for k in range(1, 4):
            for lag in CROSS_L:
                cols.append(centre * delayed(r ** k * sigma[k], 2 + lag))
    return np.stack(cols, 1)


def dpd(x, coef_int, shifts, cross=True, gain=1.0):
    """u = x + sum c_i/2^16 B_i, then the output gain and 16-bit saturation."""
    nterms = NTERMS if cross else TAPS * ORDERS
    u = x + basis(x, shifts, cross) @ (coef_int[:nterms] / 2 ** 16)
    u = u * gain
    return np.clip(u.real, -32768, 32767) + 1j * np.clip(u.imag, -32768, 32767)


def quantize_coef(c):
    """Integer-unit coefficients to S18, round half up, saturate."""
    def q(v):
        return np.clip(np.floor(v + 0.5), -2 ** 17, 2 ** 17 - 1)
    re, im = q(c.real), q(c.imag)
    saturated = int(np.sum((np.floor(c.real + 0.5) != re) | (np.floor(c.imag + 0.5) != im)))
    return re + 1j * im, saturated


# AMPLIFIER AND OBSERVATION PATH

PA = dict(
    backoff_db=9.0,                          # input RMS below the Rapp knee
    smoothness=2.0,                          # Rapp p
    ampm_deg=30.0,                           # AM/PM at saturation
    pre=np.array([1.0, -0.10 + 0.05j, 0.02]),          # Wiener filter
    post=np.array([1.0, 0.06 - 0.04j, -0.015]),        # Hammerstein filter
)


def amplifier(u, pa=PA, level_dbfs=LEVEL_DBFS, knee_db=0.0, ampm_drift_deg=0.0):
    """Wiener-Hammerstein: FIR, Rapp AM/AM with AM/PM, FIR. u in integer units.

    knee_db moves the Rapp knee and ampm_drift_deg adds to the AM/PM at
    saturation, as the drift of the closed-loop harness does. The small-signal
    gain stays one.
    """
    drive = 10 ** (-pa['backoff_db'] / 20) / 10 ** (level_dbfs / 20) / 2 ** 15
    v = np.convolve(u * drive, pa['pre'])[:len(u)]
    a = np.abs(v) / 10 ** (knee_db / 20)
    p = pa['smoothness']
    am = 1 / (1 + a ** (2 * p)) ** (1 / (2 * p))
    pm = np.deg2rad(pa['ampm_deg'] + ampm_drift_deg) * a * a / (1 + a * a)
    w = v * am * np.exp(1j * pm)
    return np.convolve(w, pa['post'])[:len(u)]


def fractional_delay(y, delay):
    """Circular delay of a long stream by any real number of samples."""
    freq = np.fft.fftfreq(len(y))
    return np.fft.ifft(np.fft.fft(y) * np.exp(-2j * np.pi * freq * delay))


def observe(y, delay, gain_db, phase_deg, snr_db, rng, level_dbfs=-15.0):
    """Delay, gain, phase and noise, then 16-bit observation samples."""
    z = fractional_delay(y, delay)
    z = z / np.sqrt(np.mean(np.abs(y) ** 2)) * 10 ** ((level_dbfs + gain_db) / 20)
    z = z * np.exp(1j * np.deg2rad(phase_deg)) * 2 ** 15
    noise_rms = np.sqrt(np.mean(np.abs(z) ** 2)) * 10 ** (-snr_db / 20)
    z = z + noise_rms / np.sqrt(2) * (rng.standard_normal(len(z))
                                      + 1j * rng.standard_normal(len(z)))
    return np.clip(np.round(z.real), -32768, 32767) + 1j * np.clip(np.round(z.imag), -32768, 32767)


# FARROW INTERPOLATOR

def farrow_design():
    """Least-squares Farrow table over |f| <= BAND_EDGE, symmetric in mu' = mu - 1/2."""
    offsets = np.arange(FARROW_TAPS) + FARROW_FIRST
    omega = np.linspace(-2 * np.pi * BAND_EDGE, 2 * np.pi * BAND_EDGE, 241)
    rows, rhs = [], []
    for mu_c in np.linspace(-0.5, 0.5, 97):
        e = np.exp(1j * np.outer(omega, offsets))
        rows.append(np.concatenate([e * mu_c ** p for p in range(FARROW_ORDER + 1)], 1))
        rhs.append(np.exp(1j * omega * (mu_c + 0.5)))
    a = np.vstack(rows)
    b = np.concatenate(rhs)
    coef, *_ = np.linalg.lstsq(np.vstack([a.real, a.imag]),
                               np.concatenate([b.real, b.imag]), rcond=None)
    coef = coef.reshape(FARROW_ORDER + 1, FARROW_TAPS)

    # Impose the symmetry exactly, then quantize
    mirror = coef[:, ::-1] * ((-1.0) ** np.arange(FARROW_ORDER + 1))[:, None]
    coef = (coef + mirror) / 2
    table = np.floor(coef * 2 ** FARROW_FRAC + 0.5).astype(int)

    # Unit gain at DC for every delay: row 0 sums to one, the other rows to zero
    centre = FARROW_TAPS // 2
    for p in range(0, FARROW_ORDER + 1, 2):
        excess = table[p].sum() - (2 ** FARROW_FRAC if p == 0 else 0)
        table[p][centre - 1] -= excess // 2
        table[p][centre] -= excess // 2
    return table


FARROW_TABLE = farrow_design()


def farrow_taps(mu):
    """Taps for a fractional position mu in [0, 1): Horner on mu' = mu - 1/2."""
    mu_c = mu - 0.5
    h = np.zeros(FARROW_TAPS)
    for p in range(FARROW_ORDER, -1, -1):
        h = h * mu_c + FARROW_TABLE[p] / 2 ** FARROW_FRAC
    return h


def farrow_taps_fixed(mu_q12):
    """Integer Horner of the specification: taps in Q16 for mu in Q12."""
    m = mu_q12 - 2048
    h = [int(c) for c in FARROW_TABLE[FARROW_ORDER]]
    for p in range(FARROW_ORDER - 1, -1, -1):
        h = [((hi * m + 2 ** 11) >> 12) + int(c) for hi, c in zip(h, FARROW_TABLE[p])]
    return np.array(h) / 2 ** FARROW_FRAC


def farrow_error_db(fixed=False):
    """Worst complex error over the band at every fraction of 1/4096."""
    offsets = np.arange(FARROW_TAPS) + FARROW_FIRST
    omega = np.linspace(-2 * np.pi * BAND_EDGE, 2 * np.pi * BAND_EDGE, 401)
    worst = 0.0
    for step in range(4096):
        mu = step / 4096
        h = farrow_taps_fixed(step) if fixed else farrow_taps(mu)
        resp = np.exp(1j * np.outer(omega, offsets)) @ h
        worst = max(worst, np.abs(resp - np.exp(1j * omega * mu)).max())
    return 20 * np.log10(worst)


def interpolate_const(obs, start, length, delay):
    """obs at start + delay + j, j = 0..length-1, one tap set for the pass."""
    base = int(np.floor(delay))
    h = farrow_taps(delay - base)
    first = start + base + FARROW_FIRST
    seg = obs[first:first + length + FARROW_TAPS - 1]
    return np.convolve(seg, h[::-1], mode='valid')


# ALIGNMENT

def to_8bit(v, block):
    """Power-of-two normalization from the whole block, round half up, saturate."""
    parts = np.concatenate([block.real, block.imag]).astype(np.int64)
    ones = int(np.bitwise_or.reduce(np.where(parts < 0, ~parts, parts)))
    shift = max(0, ones.bit_length() - 1 - 6)

    def q(c):
        c = c.astype(np.int64)
        if shift:
            c = (c + (1 << (shift - 1))) >> shift
        return np.clip(c, -128, 127)
    return q(v.real) + 1j * q(v.imag)


def parabola(a, b, c):
    """Offset of the peak of |R|^2 samples at -1, 0, +1 in 1/4096, clamped to 1/2."""
    den = 2 * (2 * b - a - c)
    if den <= 0:
        return 0.0
    frac = min(np.floor(abs(c - a) * 4096 / den), 2048) / 4096
    return frac if c >= a else -frac


def correlate(ref, obs_seg):
    return np.vdot(ref, obs_seg)       # sum obs conj(ref)


def align(ref, obs, settings):
    """Coarse, fine and refined delay, then the complex gain. Returns dict."""
    win = slice(CORR_START, CORR_START + CORR_LEN)
    x = ref[win]
    power = np.sum(np.abs(x) ** 2)
    if np.floor(power / CORR_LEN) < settings['power_floor']:
        return dict(reject='POWER')

    # Coarse: 8-bit, every lag once, first of equal peaks wins
    x8 = to_8bit(x, ref)
    y8 = to_8bit(obs, obs)
    best, peak = -1, 0
    for lag in range(-LAG_MAX, LAG_MAX + 1):
        r = correlate(x8, y8[CORR_START + lag:CORR_START + lag + CORR_LEN])
        m = r.real ** 2 + r.imag ** 2
        if m > best:
            best, peak = m, lag
    px8 = np.sum(np.abs(x8) ** 2)
    py8 = np.sum(np.abs(y8[CORR_START + peak:CORR_START + peak + CORR_LEN]) ** 2)
    if best * 256 < settings['peak_frac'] * px8 * py8:
        return dict(reject='PEAK')

    # Fine: full precision at the peak and both neighbours. Lag -1 takes the
    # window one sample later, so that both neighbours pair the same samples.
    r2 = []
    for j in (-1, 0, 1):
        first = CORR_START + (1 if j < 0 else 0)
        seg = obs[first + peak + j:first + peak + j + CORR_LEN]
        r2.append(np.abs(correlate(ref[first:first + CORR_LEN], seg)) ** 2)
    delay = peak + parabola(*r2)
    fine = delay

    # Refinement on interpolated data
    for _ in range(settings['refine']):
        r2 = []
        for j in (-1, 0, 1):
            first = CORR_START + (1 if j < 0 else 0)
            seg = interpolate_const(obs, first + j, CORR_LEN, delay)
            r2.append(np.abs(correlate(ref[first:first + CORR_LEN], seg)) ** 2)
        delay = np.clip(delay + parabola(*r2), -FINE_MAX + 1, FINE_MAX - 1)

    # Gain pass
    gain = correlate(x, interpolate_const(obs, CORR_START, CORR_LEN, delay)) / power
    return dict(reject=None, delay=delay, coarse=peak, fine=fine, gain=gain)


# WHITENING

def msb(v):
    """Position of the leading one of a positive number, as floor(log2)."""
    return int(np.floor(np.log2(v)))


def ldl(m):
    """M = L D L^T with unit lower L, row by row: u_ij = L_ij D_j."""
    size = len(m)
    low = np.eye(size)
    upd = np.zeros((size, size))
    diag = np.zeros(size)
    for i in range(size):
        for j in range(i):
            upd[i, j] = m[i, j] - np.sum(upd[i, :j] * low[j, :j])
            low[i, j] = upd[i, j] / diag[j]
        diag[i] = m[i, i] - np.sum(upd[i, :i] * low[i, :i])
        if diag[i] <= 0:
            raise np.linalg.LinAlgError('moment matrix not positive definite')
    return low, diag


def unit_lower_inverse(low):
    size = len(low)
    inv = np.eye(size)
    for i in range(1, size):
        for j in range(i):
            inv[i, j] = -np.sum(low[i, j:i] * inv[j:i, j])
    return inv


def order_exponents(shifts):
    """b_k ~ x r^k 2^E_k for the datapath basis: E_0 = 2, E_k = s_k - h_k."""
    return [2] + [shifts[k - 1] - HEADROOM[k - 1] for k in range(1, 7)]


def whitener(moments, exps, orders):
    """Whitening matrix T (rows k, columns j over orders) with v = T b at rms 2^12."""
    q = [(msb(moments[2 * k]) + 1) >> 1 for k in orders]
    size = len(orders)
    m = np.zeros((size, size))
    for a, k in enumerate(orders):
        for b, j in enumerate(orders):
            s = j + k
            rj, rk = s // 2, s - s // 2
            m[a, b] = moments[s] * 2.0 ** (exps[j] + exps[k] - exps[rj] - exps[rk] - q[a] - q[b])
    low, diag = ldl(m)
    w = unit_lower_inverse(low)
    wt = w * 2.0 ** (np.array(q)[:, None] - np.array(q)[None, :])
    g = np.array([max(q[a] - 18 + ((msb(diag[a]) + 1) >> 1), -13) for a in range(size)])
    return wt / 2.0 ** g[:, None], diag


def whitened_basis(b, t_aligned, t_cross, cross=True):
    """v in coefficient order from datapath basis b (N x 47), taps from tap-0 history."""
    w0 = b[:, 0:7] @ t_aligned.T
    cols = [delayed(w0[:, k], m) for m in range(TAPS) for k in range(ORDERS)]
    if cross:
        for k in (1, 2, 3):
            for j in range(4):
                idx = [35 + 4 * (kk - 1) + j for kk in (1, 2, 3)]
                cols.append(b[:, idx] @ t_cross[k - 1])
    return np.stack(cols, 1)


def map_back(a, t_aligned, t_cross, cross=True):
    """Datapath coefficient change (integer units) for a whitened update a."""
    dc = np.zeros(NTERMS, complex)
    for m in range(TAPS):
        dc[7 * m:7 * m + 7] = t_aligned.T @ a[7 * m:7 * m + 7]
    if cross:
        for j in range(4):
            idx = [35 + 4 * (k - 1) + j for k in (1, 2, 3)]
            dc[idx] = t_cross.T @ a[idx]
    # prediction v a = b T^T a / 2^12 and the datapath adds c b / 4 / 2^16
    return dc * 4 * 2 ** 16 / 2 ** 12


# LMS

def lms_pass(v, e0, steps, delay, a):
    """Complex LMS on the whitened basis with the predicted-effect error.

    v is at unit power (integer whitened basis / 2^12), e0 and a in input LSB.
    The prediction of sample n sees the updates of samples up to n - 1 - delay.
    """
    pending = []
    committed = a.copy()
    for n in range(len(e0)):
        e = e0[n] - v[n] @ committed
        du = steps * np.conj(v[n]) * e
        a = a + du
        pending.append(du)
        if len(pending) > delay:
            committed = committed + pending.pop(0)
    return a


# METRICS

def psd(y, nseg=4096):
    window = np.hanning(nseg)
    acc = np.zeros(nseg)
    for i in range((len(y) - nseg) // (nseg // 2) + 1):
        seg = y[i * nseg // 2:i * nseg // 2 + nseg]
        acc += np.abs(np.fft.fft(seg * window)) ** 2
    return np.fft.fftfreq(nseg, 1 / FS), acc


def acpr_db(y, carriers):
    """Worse adjacent 98.28 MHz channel against the mean power of a carrier."""
    freq, p = psd(y)

    def band(centre):
        return p[np.abs(freq - centre) <= CARRIER_BW / 2].sum()
    carrier = np.mean([band(c) for c in CENTRES[carriers]])
    lo, hi = min(CENTRES[carriers]), max(CENTRES[carriers])
    return 10 * np.log10(max(band(lo - 100e6), band(hi + 100e6)) / carrier)


def nmse_db(y, x, edge=64):
    """min over complex gain g and delay tau of |y - g x(n - tau)|^2 / |g x|^2."""
    inner = slice(edge, len(x) - edge)

    def err(tau):
        xd = fractional_delay(x, tau)[inner]
        g = np.vdot(xd, y[inner]) / np.vdot(xd, xd)
        return np.sum(np.abs(y[inner] - g * xd) ** 2) / np.sum(np.abs(g * xd) ** 2)
    lo, hi = -1.0, 1.0
    for _ in range(30):                              # golden section
        a = hi - (hi - lo) * 0.618
        b = lo + (hi - lo) * 0.618
        if err(a) < err(b):
            hi = b
        else:
            lo = a
    tau = (lo + hi) / 2
    return 10 * np.log10(err(tau)), tau


# LOOP

SETTINGS = dict(
    power_floor=10737,           # mean |x|^2 in LSB^2 over the window, -50 dBFS
    peak_frac=64,                # 0.25 in U0.8
    refine=3,
    err_bound_db=-10.0,          # block error power against reference power
    norm_bound=32 * 2.0 ** 32,   # squared coefficient norm, integer units
    step_shift=[11, 11, 11, 13, 16, 19, 22],
    leak_shift=7,
    update_delay=2,
    passes=1,
    cross=True,
)

OBS_PATH = dict(delay=255.5, gain_db=-3.0, phase_deg=70.0, snr_db=50.0)

BLOCKS = 20
BLOCK_STRIDE = 8192
MARGIN = 512
EVAL_LEN = 32768


def order_of_terms(cross=True):
    orders = [k for m in range(TAPS) for k in range(ORDERS)]
    if cross:
        orders += [k for k in (1, 2, 3) for _ in range(4)]
    return np.array(orders)


def adapt_block(ref, cap, coef, shifts, settings, first):
    """One capture block: alignment, pre-pass, whitening, LMS and write-back."""
    cross = settings['cross']
    nterms = NTERMS if cross else TAPS * ORDERS
    al = align(ref, cap, settings)
    if al['reject']:
        return dict(reject=al['reject'])

    # Pre-pass
    use = slice(USE_START, USE_START + USE_LEN)
    y_norm = interpolate_const(cap, USE_START, USE_LEN, al['delay']) / al['gain']
    e0 = ref[use] - y_norm
    err_db = 10 * np.log10(np.sum(np.abs(e0) ** 2) / np.sum(np.abs(ref[use]) ** 2))
    if err_db > settings['err_bound_db']:
        al.update(halt='ERROR', revert=not first, err_db=err_db)
        return al
    b = 4 * basis(ref[USE_START - 4:USE_START + USE_LEN], shifts, cross)[4:]
    rep = [(s // 2, s - s // 2) for s in range(13)]
    moments = np.array([np.sum((b[:, j] * np.conj(b[:, k])).real) for j, k in rep])
    exps = order_exponents(shifts)
    try:
        t_al, _ = whitener(moments, exps, list(range(ORDERS)))
        t_cr, _ = whitener(moments, exps, [1, 2, 3])
    except np.linalg.LinAlgError:
        return dict(reject='WHITEN')

    # Main passes
    steps = 2.0 ** -np.array(settings['step_shift'])[order_of_terms(cross)]
    v = whitened_basis(b, t_al, t_cr, cross) / 2 ** 12
    a = np.zeros(nterms, complex)
    for _ in range(settings['passes']):
        a = lms_pass(v, e0, steps, settings['update_delay'], a)

    # Write-back
    dc = map_back(np.concatenate([a, np.zeros(NTERMS - nterms)]), t_al, t_cr, cross)
    leak = np.floor(coef.real / 2 ** settings['leak_shift'] + 0.5) \
        + 1j * np.floor(coef.imag / 2 ** settings['leak_shift'] + 0.5)
    cand, sat = quantize_coef(coef - leak + dc)
    norm = np.sum(np.abs(cand) ** 2)
    if norm > settings['norm_bound']:
        al.update(halt='NORM', err_db=err_db)
        return al
    al.update(halt=None, coef=cand, sat=sat, err_db=err_db, norm=norm)
    return al


def run_case(carriers, settings=SETTINGS, obs_path=OBS_PATH, seed=1, blocks=BLOCKS,
             out=sys.stdout, pa=PA):
    rng = np.random.default_rng(seed)
    nsym = int(np.ceil((MARGIN + blocks * BLOCK_STRIDE + EVAL_LEN + 2 * MARGIN)
                       / (NFFT + NCP)))
    x = to_int16(ofdm(carriers, nsym, rng))
    shifts = choose_shifts(np.abs(x).max() / 2 ** 15)
    cross = settings['cross']
    coef = np.zeros(NTERMS, complex)
    eval_x = x[-EVAL_LEN - MARGIN:-MARGIN]

    def evaluate(c):
        y = amplifier(dpd(eval_x, c, shifts, cross), pa)
        n, tau = nmse_db(y, eval_x)
        return n, acpr_db(y, carriers)

    n0, a0 = evaluate(coef)
    rows = [dict(block=0, nmse=n0, acpr=a0)]
    print('%d carrier(s), shifts s1..s6 = %s' % (carriers, shifts), file=out)
    print('block  NMSE dB  ACPR dBc  delay       error dB  max|c|  norm    sat', file=out)
    print('%5d  %7.2f  %8.2f' % (0, n0, a0), file=out)
    first = True
    for blk in range(1, blocks + 1):
        start = MARGIN + (blk - 1) * BLOCK_STRIDE
        seg = x[start - MARGIN:start + CAP_LEN + MARGIN]
        y = amplifier(dpd(seg, coef, shifts, cross), pa)
        obs = observe(y, obs_path['delay'], obs_path['gain_db'], obs_path['phase_deg'],
                      obs_path['snr_db'], rng)
        res = adapt_block(seg[MARGIN:MARGIN + CAP_LEN], obs[MARGIN:MARGIN + CAP_LEN],
                          coef, shifts, settings, first)
        if res.get('reject'):
            print('%5d  rejected, %s' % (blk, res['reject']), file=out)
            continue
        if res.get('halt'):
            print('%5d  halted, %s%s' % (blk, res['halt'], ', revert' if res.get('revert') else ''),
                  file=out)
            break
        coef = res['coef']
        first = False
        n, a_db = evaluate(coef)
        cmax = np.abs(np.concatenate([coef.real, coef.imag])).max() / 2 ** 16
        norm = res['norm'] / 2.0 ** 32
        rows.append(dict(block=blk, nmse=n, acpr=a_db, delay=res['delay'], err=res['err_db'],
                         cmax=cmax, norm=norm, sat=res['sat']))
        print('%5d  %7.2f  %8.2f  %10.4f  %8.2f  %6.3f  %6.2f  %3d'
              % (blk, n, a_db, res['delay'], res['err_db'], cmax, norm, res['sat']), file=out)
    return rows, shifts


def verdict(rows, out=sys.stdout):
    a0 = rows[0]['acpr']
    hit_n = next((r['block'] for r in rows[1:] if r['nmse'] < -40), None)
    hit_a = next((r['block'] for r in rows[1:] if a0 - r['acpr'] >= 15), None)
    ok = hit_n is not None and hit_a is not None and len(rows) == BLOCKS + 1
    print('NMSE below -40 dB from block %s, ACPR 15 dB better from block %s, '
          'last block %.2f dB / %.2f dBc: %s'
          % (hit_n, hit_a, rows[-1]['nmse'], rows[-1]['acpr'], 'PASS' if ok else 'FAIL'),
          file=out)
    return ok


# DELAY SWEEP

DELAYS = [0.0, 0.25, 1.5, 17.77, 63.03, 100.3, 128.5, 200.125, 254.96, 255.0, 255.5]


def delay_sweep(out=sys.stdout):
    """Estimate against truth for a linear path (noise, gain, phase) and with the PA."""
    ok = True
    print('carriers  delay     linear: est     error    with PA: est - delay', file=out)
    for carriers in (1, 4):
        rng = np.random.default_rng(7)
        x = to_int16(ofdm(carriers, 1, rng))
        shifts = choose_shifts(np.abs(x).max() / 2 ** 15)
        for num, d in enumerate(DELAYS):
            seg = x[num * 3000:num * 3000 + CAP_LEN + 2 * MARGIN]
            y_pa = amplifier(dpd(seg, np.zeros(NTERMS, complex), shifts))
            est = []
            for y in (seg.astype(complex), y_pa):
                obs = observe(y, d, -3.0, 70.0, 50.0, rng)
                al = align(seg[MARGIN:MARGIN + CAP_LEN], obs[MARGIN:MARGIN + CAP_LEN], SETTINGS)
                est.append(al['delay'])
            err = est[0] - d
            ok &= abs(err) < 1 / 32
            print('%8d  %8.3f  %12.4f  %8.4f  %12.4f' % (carriers, d, est[0], err, est[1] - d),
                  file=out)
    print('every linear error below 1/32 sample: %s' % ('PASS' if ok else 'FAIL'), file=out)
    return ok


# CONVERGENCE BUDGET

def db(v):
    return 20 * np.log10(max(v, 1e-30))


def mode_budget(carriers, settings=SETTINGS, out=sys.stdout):
    """Per-block gain of each mode of the step-weighted whitened correlation."""
    rng = np.random.default_rng(3)
    x = to_int16(ofdm(carriers, 1, rng))
    shifts = choose_shifts(np.abs(x).max() / 2 ** 15)
    ref = x[MARGIN:MARGIN + CAP_LEN]
    b = 4 * basis(ref[USE_START - 4:USE_START + USE_LEN], shifts)[4:]
    rep = [(s // 2, s - s // 2) for s in range(13)]
    moments = np.array([np.sum((b[:, j] * np.conj(b[:, k])).real) for j, k in rep])
    exps = order_exponents(shifts)
    t_al, diag = whitener(moments, exps, list(range(ORDERS)))
    t_cr, _ = whitener(moments, exps, [1, 2, 3])
    v = whitened_basis(b, t_al, t_cr) / 2 ** 12
    steps = 2.0 ** -np.array(settings['step_shift'])[order_of_terms()]
    r = v.conj().T @ v / len(v)
    root = np.sqrt(steps)
    kappa = np.linalg.eigvalsh(root[:, None] * r * root[None, :])
    gain = 1 - np.exp(-settings['passes'] * USE_LEN * kappa)
    leak = 2.0 ** -settings['leak_shift']
    after = (1 - gain) ** BLOCKS
    bias = leak * (1 - gain) / (gain + leak * (1 - gain))
    print('%d carrier(s): LDL diagonal %s' % (carriers, ' '.join('%.2e' % d for d in diag)),
          file=out)
    print('per-block gain   modes  left after %d blocks  leakage bias' % BLOCKS, file=out)
    edges = [1.0, 0.5, 0.1, 0.02, 0.005, 0.0]
    for hi, lo in zip(edges[:-1], edges[1:]):
        sel = (gain <= hi) & (gain > lo)
        if sel.any():
            print('%5.3f .. %5.3f  %5d  %8.1f .. %6.1f dB  %6.1f .. %6.1f dB'
                  % (lo, hi, sel.sum(), db(after[sel].min()), db(after[sel].max()),
                     db(bias[sel].min()), db(bias[sel].max())), file=out)
    print('whitened mean power per sample, max and min: %.2f %.2f'
          % (np.abs(np.diag(r)).max(), np.abs(np.diag(r)).min()), file=out)
    peak = np.max(np.sum(np.abs(v) ** 2 * steps[None, :], 1))
    print('largest instantaneous sum of mu_i |v_i|^2: %.2f' % peak, file=out)


# FARROW TABLE

def table_vh(out=sys.stdout):
    print('// Farrow coefficient table, generated by dv/py/adp_proto.py table.', file=out)
    print('', file=out)
    print('// C(p, i) of mu^p at tap offset i - 3, S18 with 16 fractional bits', file=out)
    for p in range(FARROW_ORDER + 1):
        for i in range(FARROW_TAPS):
            value = int(FARROW_TABLE[p][i])
            print('localparam signed [17:0] TMO_FARROW_C%d_%d = %s18\'sd%d;'
                  % (p, i, '-' if value < 0 else '', abs(value)), file=out)


def main(argv=None):
    parser = argparse.ArgumentParser(
        description='Floating-point prototype of the adaptation loop.')
    parser.add_argument('what', choices=['run', 'delay', 'budget', 'farrow', 'table'])
    parser.add_argument('--carriers', type=int, nargs='+', default=[1, 4])
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--blocks', type=int, default=BLOCKS)
    args = parser.parse_args(argv)
    ok = True
    if args.what == 'run':
        for c in args.carriers:
            t0 = time.time()
            rows, _ = run_case(c, seed=args.seed, blocks=args.blocks)
            ok &= verdict(rows)
            print('%.0f s' % (time.time() - t0))
    elif args.what == 'delay':
        ok = delay_sweep()
    elif args.what == 'budget':
        for c in args.carriers:
            mode_budget(c)
    elif args.what == 'farrow':
        for fixed in (False, True):
            err = farrow_error_db(fixed)
            ok &= err < -55
            print('Farrow %d taps, order %d, %s Horner: worst error %.1f dB over '
                  '|f| <= %.4f fs at 4096 fractions: %s'
                  % (FARROW_TAPS, FARROW_ORDER, 'integer' if fixed else 'double', err,
                     BAND_EDGE, 'PASS' if err < -55 else 'FAIL'))
    else:
        table_vh()
    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
