#!/usr/bin/env python3
"""Design one zone's equalizer and detector and write its zone case file."""
import argparse
import itertools
import os
import re
import sys

import numpy as np

from gen_interp_table import table as interp_table

# CHANNEL MODEL (the reference model's channel)
PEAK_LSB = 16.0  # isolated transition peak at the ADC
TAIL_BITS = 64  # transitions farther away are left out of a sample
ADC_MIN = -32
ADC_MAX = 31
NOISE_OFF_DB = 100.0

# ZONE CONTENT
CODEWORDS = [0x01, 0x02, 0x04, 0x05, 0x06, 0x08, 0x09, 0x0A,
             0x0C, 0x0D, 0x10, 0x11, 0x12, 0x14, 0x15, 0x16]
TARGET = 16 * np.array([1, 1, 0, -1, -1])  # equalized response to NRZ levels
SLICE_THR = 16
EQ_TAPS = 10
Y_PER_ADC = 4  # interpolator output LSBs per ADC LSB
FRACTION_BITS = 24
COEF_ONE = 128  # Q3.7
REL_STEPS = 10  # reliability steps per noise standard deviation
REL_SHIFT = 7
BOUNDARY_FILTER = [0, 0, 1, 1, 2]
ZONE_WORD_BITS = 256
ZONE_WORDS = 4

# LOOP SETTINGS (timing gain shifts, adaptation step shifts, words from
# qualification to tracking)
LOOP_FIELDS = {"kp_acq": ("KP_ACQ", "LOOP_SHIFT", 9), "ki_acq": ("KI_ACQ", "LOOP_SHIFT", 6),
               "kp_trk": ("KP_TRK", "LOOP_SHIFT", 11), "ki_trk": ("KI_TRK", "LOOP_SHIFT", 9),
               "lms_shift": ("LMS_SHIFT", "ADAPT_SHIFT", 10), "gain_shift": ("GAIN_SHIFT", "ADAPT_SHIFT", 7),
               "dc_shift": ("DC_SHIFT", "ADAPT_SHIFT", 9), "track_delay": ("TRACK_DELAY", "TRACK_DELAY", 0)}

# CHECKS
HIGH_SNR_DB = 30.0
PREAMBLE_BITS = 512


def load_fields(path):
    """Zone field offsets and widths from the register header."""
    fields = {}
    pattern = re.compile(r"#define TCR_([FW])_(\w+)(?:\(([\w, ]+)\))?\s+(.+?)\s*$")
    with open(path) as header:
        for line in header:
            match = pattern.match(line)
            if not match:
                continue
            kind, name, params, expr = match.groups()
            if params:
                fields[kind + "_" + name] = eval(f"lambda {params}: {expr}")
            else:
                fields[kind + "_" + name] = int(expr, 0)
    return fields


# CHANNEL
def coded_levels(rng, nibbles, lead_bits):
    """NRZ levels (+1/-1): a run of -1, then codewords of random nibbles."""
    words = np.array(CODEWORDS)[rng.integers(0, 16, nibbles)]
    nrzi = ((words[:, None] >> np.arange(4, -1, -1)) & 1).ravel()
    levels = np.concatenate([np.zeros(lead_bits, dtype=int), np.cumsum(nrzi) & 1])
    return 2 * levels - 1


def preamble_levels(bits):
    return np.where(np.arange(bits) % 4 < 2, 1, -1)


def lorentzian(t, density):
    return 1.0 / (1.0 + (2.0 * t / density) ** 2)


def read_signal(levels, positions, density):
    """Read-back signal at track positions in bit periods; level outside the track held."""
    steps = np.zeros(len(levels))
    steps[1:] = (levels[1:] - levels[:-1]) / 2
    base = np.floor(positions).astype(int)
    signal = np.zeros(len(positions))
    for offset in range(-TAIL_BITS, TAIL_BITS + 1):
        bit = base + offset
        inside = (bit >= 1) & (bit < len(levels))
        t = positions - bit
        near = inside & (np.abs(t) <= TAIL_BITS)
        signal[near] += steps[bit[near]] * lorentzian(t[near], density)
    return signal


def noise_sigma(snr_db, density, step):
    """Noise per ADC sample: SNR is the energy of the isolated transition response
    over the noise power in the bit rate's Nyquist band, which holds 1/step of
    the power of white noise sampled step times a bit."""
    if snr_db >= NOISE_OFF_DB:
        return 0.0
    energy = PEAK_LSB ** 2 * np.pi * density / 4.0
    return np.sqrt(step * energy / 10 ** (snr_db / 10))


def render_adc(levels, first, step, density, sigma, rng, count):
    m = np.arange(count)
    signal = read_signal(levels, (m - first) / step, density)
    noise = sigma * rng.standard_normal(count) if sigma > 0 else 0.0
    return np.clip(np.round(PEAK_LSB * signal + noise), ADC_MIN, ADC_MAX).astype(np.int64)


# EQUALIZER DESIGN
def target_response(levels, delay):
    out = np.zeros(len(levels))
    for i, g in enumerate(TARGET):
        shift = delay + i
        out[shift:] += g * levels[:len(levels) - shift]
    return out


def tap_matrix(y):
    matrix = np.zeros((len(y), EQ_TAPS))
    for t in range(EQ_TAPS):
        matrix[t:, t] = y[:len(y) - t]
    return matrix


def design_equalizer(y, levels, noise_acf):
    """Least-squares taps for every delay with the noise as a load on the
    correlation matrix. Several delays fit about equally well, so the one
    nearest the middle of the taps is taken among those within 1% of the
    smallest error, which leaves room for both tails of the response."""
    matrix = tap_matrix(y)
    keep = slice(96, len(y) - 8)
    noise = np.array([[noise_acf[abs(i - j)] for j in range(EQ_TAPS)] for i in range(EQ_TAPS)])
    fits = []
    for delay in range(EQ_TAPS - 2):
        a = matrix[keep]
        b = target_response(levels, delay)[keep]
        taps = np.linalg.solve(a.T @ a + len(b) * noise, a.T @ b)
        mse = np.mean((a @ taps - b) ** 2) + taps @ noise @ taps
        fits.append((mse, delay, taps))
    smallest = min(fit[0] for fit in fits)
    middle = (EQ_TAPS - len(TARGET) + 1) / 2
    return min((fit for fit in fits if fit[0] <= 1.01 * smallest), key=lambda fit: abs(fit[1] - middle))


def quantize_equalizer(taps):
    gain = int(np.ceil(65536 * np.max(np.abs(taps)) / 511))
    assert 0 < gain < 1024, "equalizer gain out of range"
    codes = np.round(65536 * taps / gain).astype(int)
    assert codes.min() >= -512 and codes.max() <= 511
    return codes, gain


def noise_covariance(y, levels, codes, gain, delay, noise_acf):
    """Covariance of (z_k, z_k+1, z_k+2) about the target: channel noise through
    the equalizer, what the equalizer leaves of the noiseless read, and the
    output rounding."""
    taps = codes * gain / 65536
    residual = (tap_matrix(y) @ taps - target_response(levels, delay))[96:-8]
    cov = np.zeros((3, 3))
    for i in range(3):
        for j in range(3):
            noise = sum(taps[t] * taps[u] * noise_acf[abs(i - j - t + u)]
                        for t in range(EQ_TAPS) for u in range(EQ_TAPS))
            lag = abs(i - j)
            res = np.mean(residual[:len(residual) - lag] * residual[lag:])
            cov[i, j] = noise + res + (1.0 / 12 if i == j else 0.0)
    return cov


# DETECTOR DESIGN
def constellation(case):
    """ISI-free points of (a_k, a_k+1, a_k+2) allowed after a_k-1 = case."""
    points, labels = [], []
    g = TARGET
    for a in itertools.product([1, -1], repeat=3):
        transitions = (a[0] != case, a[1] != a[0], a[2] != a[1])
        if all(transitions):
            continue
        points.append([g[0] * a[0], g[0] * a[1] + g[1] * a[0],
                       g[0] * a[2] + g[1] * a[1] + g[2] * a[0]])
        labels.append(1 if a[0] > 0 else 0)
    return np.array(points, dtype=float), np.array(labels)


CODES = np.arange(32)
BIT_VALUES = 1 << np.arange(5)
SUBSETS = [s for r in range(4) for s in itertools.combinations(range(5), r)]


class Geometry:
    """Points and five boundary normals (unit rows); distances from every point
    to the closure of every comparator cell for given thresholds. The distance
    to a cell is found by projecting onto every set of up to three boundaries
    and keeping the nearest projection that lies in the cell."""

    def __init__(self, points, labels, normals):
        self.points = points
        self.labels = labels
        self.normals = normals
        count = len(SUBSETS)
        self.project = np.zeros((count, 3, 3))
        self.shift = np.zeros((count, 5, 3))
        self.valid = np.ones(count, dtype=bool)
        self.free = np.ones((count, 5), dtype=bool)
        for index, subset in enumerate(SUBSETS):
            s = list(subset)
            self.free[index, s] = False
            if not s:
                continue
            n = normals[s]
            gram = n @ n.T
            if abs(np.linalg.det(gram)) < 1e-9:
                self.valid[index] = False
                continue
            a = n.T @ np.linalg.inv(gram)
            self.project[index] = a @ n
            self.shift[index, s] = a.T

    def distances(self, offsets):
        move = np.einsum("pi,sji->spj", self.points, self.project) - (offsets @ self.shift)[:, None, :]
        dist = np.linalg.norm(move, axis=2)
        signed = (self.points[None] - move) @ self.normals.T - offsets
        free = self.free[:, None, :]
        not_above = ((signed < -1e-9) & free) @ BIT_VALUES
        not_below = ((signed > 1e-9) & free) @ BIT_VALUES
        ok = (((CODES & not_above[:, :, None]) == 0) & ((~CODES & not_below[:, :, None]) == 0)
              & self.valid[:, None, None])
        return np.where(ok, dist[:, :, None], np.inf).min(axis=0)

    def margins(self, offsets):
        distances = self.distances(np.asarray(offsets, dtype=float))
        nearest = np.argmin(distances, axis=0)
        cells = self.labels[nearest].copy()
        cells[~np.isfinite(distances.min(axis=0))] = -1
        opposite = (cells[None, :] >= 0) & (cells[None, :] != self.labels[:, None])
        return np.where(opposite, distances, np.inf).min(axis=1), cells

    def score(self, offsets):
        m, _ = self.margins(offsets)
        m = np.minimum(m, 100.0)
        return m.min() + 1e-3 * m.mean()


def boundary_normals(directions):
    return np.array([directions[BOUNDARY_FILTER[b]] for b in range(5)])


def design_detector(points, labels, rng):
    """Three directions and five thresholds in the white domain, maximizing the
    smallest distance from a point to the region of the other class. Every
    choice of three bisector normals of opposite-class pairs is tried with
    thresholds at midpoints between projected points, and the best is then
    refined by a seeded random search."""
    directions = []
    for i in np.flatnonzero(labels == 1):
        for j in np.flatnonzero(labels == 0):
            d = points[i] - points[j]
            d /= np.linalg.norm(d)
            if all(abs(d @ e) < 0.9999 for e in directions):
                directions.append(d)

    def candidates(direction):
        projections = np.unique(np.round(points @ direction, 9))
        return list((projections[1:] + projections[:-1]) / 2)

    best = (-np.inf, None, None)
    for pair in itertools.combinations(range(len(directions)), 2):
        for single in range(len(directions)):
            if single in pair:
                continue
            chosen = [directions[pair[0]], directions[pair[1]], directions[single]]
            geometry = Geometry(points, labels, boundary_normals(chosen))
            options = [candidates(chosen[BOUNDARY_FILTER[b]]) for b in range(5)]
            thresholds = [o[len(o) // 2] for o in options]
            current = geometry.score(thresholds)
            for _ in range(3):
                improved = False
                for b in range(5):
                    for value in options[b]:
                        trial = list(thresholds)
                        trial[b] = value
                        s = geometry.score(trial)
                        if s > current + 1e-12:
                            current, thresholds, improved = s, trial, True
                if not improved:
                    break
            if current > best[0]:
                best = (current, chosen, thresholds)

    # local refinement of directions and thresholds
    current, chosen, thresholds = best
    chosen = [np.array(d) for d in chosen]
    thresholds = np.array(thresholds)
    step = 0.05
    for _ in range(3000):
        trial_dirs = [d + step * rng.standard_normal(3) for d in chosen]
        trial_dirs = [d / np.linalg.norm(d) for d in trial_dirs]
        trial_thr = thresholds + step * rng.standard_normal(5)
        s = Geometry(points, labels, boundary_normals(trial_dirs)).score(trial_thr)
        if s > current:
            current, chosen, thresholds = s, trial_dirs, trial_thr
    return chosen, thresholds


def quantize_detector(chosen, thresholds, whiten):
    """Filters in the equalizer domain, largest coefficient 1.0, in Q3.7; thresholds in LSBs."""
    q = np.zeros((3, 3), dtype=int)
    thr = np.zeros(5, dtype=int)
    for m in range(3):
        coef = whiten.T @ chosen[m]
        scale = coef[np.argmax(np.abs(coef))]
        q[m] = np.round(COEF_ONE * coef / scale).astype(int)
        for b in range(5):
            if BOUNDARY_FILTER[b] == m:
                thr[b] = int(np.round(thresholds[b] / scale))
    return q, thr


def real_detector(chosen, thresholds, whiten):
    """Filters with their largest coefficient at 1.0 and case-1 thresholds in
    LSBs, before quantization, for the floating-point receiver."""
    filters = np.zeros((3, 3))
    real_thr = np.zeros(5)
    for m in range(3):
        coef = whiten.T @ chosen[m]
        scale = coef[np.argmax(np.abs(coef))]
        filters[m] = coef / scale
        for b in range(5):
            if BOUNDARY_FILTER[b] == m:
                real_thr[b] = thresholds[b] / scale
    return filters, real_thr


def reliability_scales(q, cov):
    """Per-boundary scale giving REL_STEPS reliability steps per noise standard
    deviation of the boundary's filter output, with shift REL_SHIFT."""
    scales = []
    for b in range(5):
        coef = q[BOUNDARY_FILTER[b]] / COEF_ONE
        sigma = float(np.sqrt(coef @ cov @ coef))
        scales.append(int(np.clip(np.round(REL_STEPS * (1 << REL_SHIFT) / sigma), 1, 255)))
    return scales


def decision_tables(q, thr, whiten):
    """Decision table per case by the class of the nearest point of each cell,
    with the margins of the quantized detector in noise standard deviations."""
    unwhiten = np.linalg.inv(whiten)
    tables, worst = [], np.inf
    for case in (0, 1):
        points, labels = constellation(1 if case else -1)
        offsets = (thr if case else -thr) * COEF_ONE
        normals = np.array([q[BOUNDARY_FILTER[b]] @ unwhiten for b in range(5)], dtype=float)
        norms = np.linalg.norm(normals, axis=1)
        geometry = Geometry(points @ whiten.T, labels, normals / norms[:, None])
        m, cells = geometry.margins(offsets / norms)
        worst = min(worst, m.min())
        tables.append(sum(1 << y for y in range(32) if cells[y] == 1))
    return tables, worst


# FIXED-POINT CHAIN
def sat8(value):
    return np.clip(value, -128, 127)


def interpolator_sum(x, omega_q, phase_q, bits):
    table = interp_table()
    position = phase_q + np.arange(bits, dtype=np.int64) * omega_q
    n = position >> FRACTION_BITS
    phase = (position >> (FRACTION_BITS - 6)) & 63
    acc = np.zeros(bits, dtype=x.dtype)
    for t in range(8):
        acc += table[phase, t] * x[n - 3 + t]
    return acc


def interpolate(adc, omega_q, phase_q, bits):
    return sat8((interpolator_sum(adc, omega_q, phase_q, bits) + 32) >> 6)


def read_track(levels, density, omega_q, phase_q, sigma, rng):
    """Interpolator output of a read from track bit 0, which lies at sample 8
    plus the start phase, so read bit k is track bit k."""
    step = omega_q / (1 << FRACTION_BITS)
    first = phase_q / (1 << FRACTION_BITS) + 8
    count = int(first + len(levels) * step) + 16
    adc = render_adc(levels, first, step, density, sigma, rng, count)
    return interpolate(adc, omega_q, phase_q + (8 << FRACTION_BITS), len(levels) - 8)


def interpolated_noise(omega_q, sigma, rng, lags, count=200000):
    """Autocorrelation of white ADC noise after the interpolator, in output LSBs."""
    x = sigma * rng.standard_normal(int(count * 8 / 7) + 16)
    y = interpolator_sum(x, omega_q, 8 << FRACTION_BITS, count) / 64
    return np.array([np.mean(y[:count - lag] * y[lag:]) for lag in range(lags)])


def equalize(y, codes, gain, dc):
    acc = np.zeros(len(y), dtype=np.int64)
    for t in range(EQ_TAPS):
        acc[t:] += codes[t] * y[:len(y) - t]
    return sat8(((acc * gain + (1 << 15)) >> 16) + dc)


def detect(z, q, thr, resp, dtab):
    n = len(z)
    padded = np.concatenate([z, np.zeros(2, dtype=np.int64)])
    filters = [(q[m, 0] * padded[:n] + q[m, 1] * padded[1:n + 1] + q[m, 2] * padded[2:n + 2]).tolist()
               for m in range(3)]
    table = []
    for h in range(16):
        c = h & 1
        row = []
        for b in range(5):
            m = BOUNDARY_FILTER[b]
            isi = 0
            for j in range(3):
                for i in range(1, 5 - j):
                    isi += q[m, j] * resp[i + j] * (1 if (h >> (i - 1)) & 1 else -1)
            row.append(int(thr[c][b]) * COEF_ONE + isi)
        table.append(row)
    f0, f1, f2 = filters
    decisions = np.zeros(n, dtype=int)
    h = 0
    for k in range(n):
        t = table[h]
        y = ((f0[k] >= t[0]) | (f0[k] >= t[1]) << 1 | (f1[k] >= t[2]) << 2
             | (f1[k] >= t[3]) << 3 | (f2[k] >= t[4]) << 4)
        d = (dtab[h & 1] >> y) & 1
        decisions[k] = d
        h = ((h << 1) | d) & 15
    return decisions


def qualification_run(z):
    tent = np.where(z > SLICE_THR, 1, np.where(z < -SLICE_THR, -1, 0))
    run = best = 0
    for k in range(2, len(tent)):
        run = run + 1 if tent[k] != 0 and tent[k] == -tent[k - 2] else 0
        best = max(best, run)
    return best


def run_chain(zone, density, snr_db, bits, seed):
    """Bit errors of the fixed-point chain over a track of a preamble and coded
    data, read from bit 0 at a start phase drawn from the seed."""
    rng = np.random.default_rng(seed)
    lead = 64
    levels = np.concatenate([-np.ones(lead, dtype=int), preamble_levels(PREAMBLE_BITS),
                             coded_levels(rng, bits // 5 + 20, 0)])
    omega_q = zone["omega"]
    phase_q = int(rng.integers(0, 1 << FRACTION_BITS))
    sigma = noise_sigma(snr_db, density, omega_q / (1 << FRACTION_BITS))
    y = read_track(levels, density, omega_q, phase_q, sigma, rng)
    z = equalize(y, zone["eq_tap"], zone["eq_gain"], 0)
    decisions = detect(z, zone["det_q"], zone["det_thr"], TARGET, zone["dtab"])

    delay = zone["delay"]
    written = (levels[:len(decisions) - delay] > 0).astype(int)
    start = lead + PREAMBLE_BITS
    end = len(written) - 4
    errors = int(np.sum(decisions[start + delay:end + delay] != written[start:end]))
    preamble_z = z[lead + delay + 16:lead + delay + PREAMBLE_BITS]
    return errors, end - start, qualification_run(preamble_z)


# ZONE FILE
def pack(zone, fields):
    value = 0

    def put(offset, width, field_value):
        nonlocal value
        field_value = int(field_value) & ((1 << width) - 1)
        assert value >> offset & ((1 << width) - 1) == 0
        value |= field_value << offset

    put(fields["F_OMEGA"], fields["W_OMEGA"], zone["omega"])
    put(fields["F_START_PHASE"], fields["W_START_PHASE"], 0)
    for t in range(EQ_TAPS):
        put(fields["F_EQ_TAP"](t), fields["W_EQ_TAP"], zone["eq_tap"][t])
    put(fields["F_EQ_GAIN"], fields["W_EQ_GAIN"], zone["eq_gain"])
    put(fields["F_EQ_DC"], fields["W_EQ_DC"], 0)
    put(fields["F_SLICE_THR"], fields["W_SLICE_THR"], SLICE_THR)
    for name, (offset, width, _) in LOOP_FIELDS.items():
        assert 0 <= zone[name] < 1 << fields["W_" + width]
        put(fields["F_" + offset], fields["W_" + width], zone[name])
    for m in range(3):
        for j in range(3):
            assert -512 <= zone["det_q"][m, j] <= 511
            put(fields["F_DET_Q"](m, j), fields["W_DET_Q"], zone["det_q"][m, j])
    for c in range(2):
        for b in range(5):
            assert -2048 <= zone["det_thr"][c][b] <= 2047
            put(fields["F_DET_THR"](c, b), fields["W_DET_THR"], zone["det_thr"][c][b])
    for i in range(5):
        put(fields["F_RESP"](i), fields["W_RESP"], TARGET[i])
    for c in range(2):
        put(fields["F_DTAB"](c), fields["W_DTAB"], zone["dtab"][c])
    for b in range(5):
        put(fields["F_REL_SCALE"](b), fields["W_REL_SCALE"], zone["rel_scale"][b])
    put(fields["F_REL_SHIFT"], fields["W_REL_SHIFT"], REL_SHIFT)
    mask = (1 << ZONE_WORD_BITS) - 1
    return [f"{(value >> (ZONE_WORD_BITS * w)) & mask:064x}" for w in range(ZONE_WORDS)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--density", type=float, required=True, help="PW50 over the bit period")
    parser.add_argument("--omega", type=float, required=True, help="ADC samples per bit")
    parser.add_argument("--snr", type=float, default=24.0, help="design SNR in dB")
    parser.add_argument("--check-snr", type=float, nargs="*", default=[26.0, 24.0, 22.0, 20.0])
    parser.add_argument("--bits", type=int, default=100000, help="bits per check run")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--regs", default="sw/tcr_regs.h")
    parser.add_argument("--output-dir", default="dv/tests/cases")
    for name, (_, _, default) in LOOP_FIELDS.items():
        parser.add_argument("--" + name.replace("_", "-"), type=int, default=default)
    args = parser.parse_args()

    fields = load_fields(args.regs)
    rng = np.random.default_rng(args.seed)
    omega_q = int(round(args.omega * (1 << FRACTION_BITS)))
    assert (1 << FRACTION_BITS) < omega_q < (8 << FRACTION_BITS) // 7

    # equalizer
    sigma = noise_sigma(args.snr, args.density, omega_q / (1 << FRACTION_BITS))
    noise_acf = interpolated_noise(omega_q, sigma, rng, 2 * EQ_TAPS)
    levels = coded_levels(rng, 8000, 64)
    y = read_track(levels, args.density, omega_q, int(rng.integers(0, 1 << FRACTION_BITS)), 0.0, rng)
    levels = levels[:len(y)]
    mse, delay, taps = design_equalizer(y, levels, noise_acf)
    codes, gain = quantize_equalizer(taps)

    # detector
    cov = noise_covariance(y, levels, codes, gain, delay, noise_acf)
    eigenvalues, eigenvectors = np.linalg.eigh(cov)
    whiten = np.diag(eigenvalues ** -0.5) @ eigenvectors.T
    points, labels = constellation(1)
    chosen, thresholds = design_detector(points @ whiten.T, labels, rng)
    q, thr = quantize_detector(chosen, thresholds, whiten)
    det_thr = [(-thr).tolist(), thr.tolist()]
    dtab, margin = decision_tables(q, thr, whiten)

    rel_scale = reliability_scales(q, cov)

    zone = {"omega": omega_q, "eq_tap": codes, "eq_gain": gain, "det_q": q, "det_thr": det_thr,
            "dtab": dtab, "delay": delay, "rel_scale": rel_scale}
    loop = {name: getattr(args, name) for name in LOOP_FIELDS}
    zone.update(loop)

    # fixed-point check
    results = []
    for snr in [NOISE_OFF_DB, HIGH_SNR_DB] + list(args.check_snr):
        errors, checked, run = run_chain(zone, args.density, snr, args.bits,
                                         args.seed * 1000 + int(snr * 10))
        results.append((snr, errors, checked, run))
        label = "no noise" if snr >= NOISE_OFF_DB else f"{snr:g} dB"
        print(f"zone {args.name}: {label}: {errors} errors in {checked} bits, "
              f"BER {errors / checked:.2e}, preamble run {run}")
    for snr, errors, checked, run in results[:2]:
        if errors or run < PREAMBLE_BITS - 64:
            sys.exit(f"zone {args.name}: errors or short qualification run at {snr:g} dB")

    lines = [
        f"// Generated by scripts/gen_zone_cases.py --name {args.name} --density {args.density:g} "
        f"--omega {args.omega:g} --snr {args.snr:g} --seed {args.seed}; do not edit.",
        f"// Equalizer delay {delay} bits: decision k is the level of the bit interpolated as bit k - {delay}.",
        f"// Detector margin {margin:.2f} noise sigma at {args.snr:g} dB; check runs of {args.bits} bits:",
    ]
    for snr, errors, checked, _ in results:
        label = "no noise" if snr >= NOISE_OFF_DB else f"{snr:g} dB"
        lines.append(f"//   {label}: {errors} bit errors")
    lines.append("// Loops: " + " ".join(f"{name} {value}" for name, value in loop.items()))
    real_filters, real_thr = real_detector(chosen, thresholds, whiten)
    lines.append("// Real equalizer taps: " + " ".join(f"{t:.9g}" for t in taps))
    lines.append("// Real detector filters: " + " ".join(f"{c:.9g}" for c in real_filters.flatten()))
    lines.append("// Real detector thresholds: " + " ".join(f"{t:.9g}" for t in real_thr))
    lines += pack(zone, fields)
    path = os.path.join(args.output_dir, f"zone_{args.name}.hex")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")

    print(f"zone {args.name}: delay {delay}, eq_tap {codes.tolist()}, eq_gain {gain}, mse {mse:.2f}")
    print(f"zone {args.name}: det_q {q.tolist()}, det_thr[1] {thr.tolist()}, "
          f"dtab {dtab[0]:08x} {dtab[1]:08x}")
    print(f"zone {args.name}: margin {margin:.2f} sigma, written {path}")


if __name__ == "__main__":
    main()
