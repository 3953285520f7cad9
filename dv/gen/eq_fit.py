"""Least-squares fit of the equalizer taps, the target and the detector weight to baud samples."""
import math

import numpy as np

TAPS = 16
CENTRE = 8
CONDITIONS = 32
CONDITION_BITS = 40
ADC_SCALE = 24.0
MARGIN = 24


def adc_codes(x):
    """ADC rounding of unit-scale samples, returned at the conditioned 8-bit scale."""
    return 4.0 * np.clip(np.floor(ADC_SCALE * x + 0.5), -32, 31)


def regressors(readers, symbols, delay):
    """Rows of FIR inputs x_r(n + 8 - j) and the past symbols of the target."""
    index = np.arange(MARGIN, len(symbols) - MARGIN)
    fir = np.stack([x[index + CENTRE - j] for x in readers for j in range(TAPS)], axis=1)
    return fir, symbols[index - delay], symbols[index - delay - 1], symbols[index - delay - 2]


def fit(readers, symbols, delay):
    """Joint least squares for taps (real, output LSBs) and g1, g2; returns g1 and g2."""
    fir, now, past1, past2 = regressors(readers, symbols, delay)
    taps = fir.shape[1]
    matrix = np.concatenate([fir / 256.0, -16.0 * past1[:, None], -16.0 * past2[:, None]], axis=1)
    solution, _, _, _ = np.linalg.lstsq(matrix, 16.0 * now, rcond=None)
    return solution[taps], solution[taps + 1]


def quantized(readers, symbols, delay, g1_q, g2_q):
    """Refit the taps for the quantized target and measure the error in y LSBs."""
    fir, now, past1, past2 = regressors(readers, symbols, delay)
    target = 16.0 * now + g1_q / 4.0 * past1 + g2_q / 4.0 * past2
    taps, _, _, _ = np.linalg.lstsq(fir / 256.0, target, rcond=None)
    taps_q = np.clip(np.round(taps), -2048, 2047).astype(np.int64)
    y = np.clip(np.floor((fir @ taps_q + 128) / 256.0), -128, 127)
    error = 4.0 * y - 4.0 * target
    return taps_q, float(np.sqrt(np.mean(error * error)))


def best_delay(readers, symbols, tool):
    """Fit every target delay and keep the one with the smallest error."""
    best = None
    for delay in range(-2, 3):
        g1, g2 = fit(readers, symbols, delay)
        if abs(g1) >= 1.95 or abs(g2) >= 1.95:
            continue
        g1_q = int(math.floor(64.0 * g1 + 0.5))
        g2_q = int(math.floor(64.0 * g2 + 0.5))
        taps_q, sigma = quantized(readers, symbols, delay, g1_q, g2_q)
        print(f"{tool}: delay {delay:+d} target [1, {g1_q / 64:.3f}, {g2_q / 64:.3f}] "
              f"error {sigma:.2f} quarter LSBs")
        if best is None or sigma < best[0]:
            best = (sigma, delay, taps_q, g1_q, g2_q)
    if best is None:
        raise SystemExit(f"{tool}: no target delay gives a usable fit")
    return best


def detector_weight(sigma):
    """Plain Euclidean metric, one LLR LSB near half a nat."""
    return int(min(255, max(1, math.floor(16384.0 / (sigma * sigma) + 0.5))))


def pack_rows(taps, g1, g2, weight):
    """Zone rows 4 to 8 and 12 to 22 as 128-bit integers, a second reader's taps from bit 192."""
    rows = {}
    fir = 0
    for j, tap in enumerate(taps):
        fir |= (int(tap) & 0xFFF) << (12 * j)
    for r in range(3):
        rows[4 + r] = (fir >> (128 * r)) & ((1 << 128) - 1)
    rows[7] = (g1 & 0xFF) | (g2 & 0xFF) << 8
    rows[8] = 0
    vector = 0
    for c in range(CONDITIONS):
        vector |= (weight & 0xFF) << (CONDITION_BITS * c + 27)
    for r in range(10):
        rows[12 + r] = (vector >> (128 * r)) & ((1 << 128) - 1)
    rows[22] = 0x3
    return rows


def write_rows(path, header, rows):
    """Write the header lines, then one ROW HEX line per row."""
    with open(path, "w", encoding="ascii") as handle:
        for line in header:
            handle.write(f"# {line}\n")
        for row in sorted(rows):
            handle.write(f"{row} {rows[row]:032x}\n")
