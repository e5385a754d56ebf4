#!/usr/bin/env python3
"""Frequency accuracy of the pilot acquisition's final pass, by formula and Monte-Carlo."""

import argparse
import math
import sys

import numpy as np

BIN_PS = 50.0
PILOT_PS = 102_400.0
TAP_PS = 2604.1666667 / 192.0
SCAN_US = 2068 / 384.0

# Reset template: a pilot pulse on taps 6 to 10 over a floor of -12
TEMPLATE = np.full(16, -12.0)
TEMPLATE[6:11] = [4.0, 32.0, 64.0, 32.0, 4.0]
PULSE = TEMPLATE[6:11]

WINDOW = 64
ORIGIN = 24.0


def pass_time_us(dwell_us, overhead_us):
    return dwell_us + SCAN_US + overhead_us


def pilots(dwell_us, miss):
    return dwell_us * 1.0e6 / PILOT_PS * (1.0 - miss)


def interpolation_factor(jitter_ps, phases=64):
    """kappa and the RMS bias in bins, averaged over the pilot's phase in its bin."""
    # Linearized about the expected histogram. The floor taps are left out,
    # because the pulse has no weight three bins from its centre.
    sigma = jitter_ps / BIN_PS
    unit = np.eye(25)
    rows = np.array([np.convolve(row, PULSE[::-1], mode="same") for row in unit])
    variances = []
    biases = []
    for phase in (np.arange(phases) + 0.5) / phases:
        edges = np.arange(-12, 14) - phase
        probability = np.diff([0.5 * (1.0 + math.erf(edge / (sigma * math.sqrt(2.0))))
                               for edge in edges])
        bins = edges[:-1] + 0.5
        smooth = np.convolve(probability, PULSE[::-1], mode="same")
        peak = int(np.argmax(smooth))
        left, centre, right = smooth[peak - 1:peak + 2]
        curvature = 2.0 * centre - left - right
        fraction = (right - left) / (2.0 * curvature)
        # Weights of each histogram bin in r - l and in 2c - l - r
        slope = rows[:, peak + 1] - rows[:, peak - 1]
        bend = 2.0 * rows[:, peak] - rows[:, peak - 1] - rows[:, peak + 1]
        # Multinomial counts
        gradient = (slope - 2.0 * fraction * bend) / (2.0 * curvature)
        mean = gradient @ probability
        variances.append(gradient ** 2 @ probability - mean ** 2)
        biases.append(bins[peak] + fraction)
    biases = np.array(biases) - np.mean(biases)
    kappa = math.sqrt(np.mean(variances)) / sigma
    return kappa, math.sqrt(np.mean(biases ** 2))


def formula(dwell_us, jitter_ps, miss, passes_apart, overhead_us):
    count = pilots(dwell_us, miss)
    kappa, bias_bins = interpolation_factor(jitter_ps)
    position_ps = kappa * jitter_ps / math.sqrt(count)
    bias_ps = bias_bins * BIN_PS
    baseline_us = passes_apart * pass_time_us(dwell_us, overhead_us)
    # Both positions' noise, and the coarse position's bias
    spread_ps = math.sqrt(2.0 * position_ps ** 2 + bias_ps ** 2)
    return spread_ps / baseline_us * 1.0e3, count, kappa, position_ps, bias_ps


def histogram_positions(positions, valid):
    """Peak and interpolated position, in bins, of pilots at positions
    (trials, hypotheses, pilots), binned on a window instead of 2,048 bins."""
    trials, hypotheses, _ = positions.shape
    index = np.floor(positions).astype(np.int64)
    inside = valid & (index >= 0) & (index < WINDOW)
    flat = (np.arange(trials * hypotheses).reshape(trials, hypotheses, 1) * WINDOW + index)
    counts = np.bincount(flat[inside], minlength=trials * hypotheses * WINDOW)
    counts = counts.reshape(trials, hypotheses, WINDOW).astype(np.float64)

    # out[k] = sum_j tap_j H[k - 15 + j]
    scores = np.zeros_like(counts)
    for tap, weight in enumerate(TEMPLATE):
        shift = tap - 15
        scores[:, :, 15:WINDOW] += weight * counts[:, :, 15 + shift:WINDOW + shift]
    scores[:, :, :16] = -np.inf
    scores[:, :, WINDOW - 1:] = -np.inf

    peak_bin = np.argmax(scores, axis=2)
    take = lambda offset: np.take_along_axis(scores, (peak_bin + offset)[..., None], 2)[..., 0]
    left, centre, right = take(-1), take(0), take(1)
    left = np.where(np.isfinite(left), left, centre)
    right = np.where(np.isfinite(right), right, centre)
    curvature = 2.0 * centre - left - right
    with np.errstate(divide="ignore", invalid="ignore"):
        fraction = np.where(curvature > 0, (right - left) / (2.0 * curvature), 0.0)
    fraction = np.clip(fraction, -0.5, 0.5)
    # Peak of out[k] sits on histogram bin k - 7, whose centre is k - 6.5
    return centre, peak_bin - 6.5 + fraction


def draw_pass(rng, trials, dwell_us, miss, jitter_ps, taps):
    """Pilot times (ps, from mid-dwell) and noise (bins) of one dwell."""
    dwell_ps = dwell_us * 1.0e6
    slots = int(math.ceil(dwell_ps / PILOT_PS)) + 1
    first = rng.uniform(0.0, PILOT_PS, size=(trials, 1))
    times = first + PILOT_PS * np.arange(slots)
    valid = (times < dwell_ps) & (rng.uniform(size=times.shape) >= miss)
    noise = rng.normal(0.0, jitter_ps, size=times.shape)
    if taps:
        # Floored to delay-line taps, whose grid slides against the pilot period
        noise -= rng.uniform(0.0, TAP_PS, size=times.shape)
    return times - 0.5 * dwell_ps, valid, noise / BIN_PS


def monte_carlo(rng, trials, dwell_us, span_ppm, offset_ppm, jitter_ps, miss, taps,
                overhead_us, chunk=20_000):
    """Frequency errors in ppb of the acquisition as the specification describes it,
    with the coarse winner's pass index for each trial."""
    span = min(span_ppm, 27)
    passes = -(-(2 * span + 1) // 8)
    step_us = pass_time_us(dwell_us, overhead_us)
    errors = []
    winners = []
    for start in range(0, trials, chunk):
        count = min(chunk, trials - start)
        best_peak = np.full(count, -np.inf)
        best_hypothesis = np.zeros(count)
        best_error = np.zeros(count)
        best_pass = np.zeros(count, dtype=np.int64)
        for number in range(passes):
            hypotheses = -span + 8 * number + np.arange(8.0)
            times, valid, noise = draw_pass(rng, count, dwell_us, miss, jitter_ps, taps)
            centre = ORIGIN + rng.uniform(size=(count, 1, 1))
            drift = (offset_ppm - hypotheses)[None, :, None] * 1.0e-6 * times[:, None, :] / BIN_PS
            positions = centre + drift + noise[:, None, :]
            peaks, found = histogram_positions(positions, valid[:, None, :])
            winner = np.argmax(peaks, axis=1)
            peak = peaks[np.arange(count), winner]
            better = peak > best_peak
            best_peak = np.where(better, peak, best_peak)
            best_hypothesis = np.where(better, hypotheses[winner], best_hypothesis)
            best_error = np.where(better, found[np.arange(count), winner] - centre[:, 0, 0],
                                  best_error)
            best_pass = np.where(better, number, best_pass)

        # Final pass. Its epochs start on the coarse position, so a pilot with
        # no drift and no coarse error sits on the bin edge at ORIGIN.
        baseline_ps = (passes - best_pass) * step_us * 1.0e6
        hypotheses = best_hypothesis[:, None] + (2.0 * np.arange(8) - 7.0) / 16.0
        times, valid, noise = draw_pass(rng, count, dwell_us, miss, jitter_ps, taps)
        residual = (offset_ppm - hypotheses) * 1.0e-6
        centre = ORIGIN - best_error[:, None] + residual * baseline_ps[:, None] / BIN_PS
        positions = (centre[:, :, None] + residual[:, :, None] * times[:, None, :] / BIN_PS
                     + noise[:, None, :])
        peaks, found = histogram_positions(positions, valid[:, None, :])
        winner = np.argmax(peaks, axis=1)
        rows = np.arange(count)
        drift_ps = (found[rows, winner] - ORIGIN) * BIN_PS
        estimate_ppm = hypotheses[rows, winner] + drift_ps / baseline_ps * 1.0e6
        errors.append((estimate_ppm - offset_ppm) * 1.0e3)
        winners.append(best_pass)
    return np.concatenate(errors), np.concatenate(winners)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dwell", type=float, nargs="+", default=[10.0, 25.0, 100.0])
    parser.add_argument("--jitter", type=float, default=30.0, help="RMS pilot jitter, ps")
    parser.add_argument("--miss", type=float, default=0.0, help="missing pilot fraction")
    parser.add_argument("--taps", action="store_true", help="floor pilot times to taps")
    parser.add_argument("--span", type=int, default=3, help="SPAN_PPM")
    parser.add_argument("--offset", type=float, nargs="+", default=[-3.0, 1.0, 1.3],
                        help="true offsets, ppm")
    parser.add_argument("--overhead", type=float, default=0.0,
                        help="time between passes beyond dwell and scan, us")
    parser.add_argument("--trials", type=int, default=20_000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    print(f"jitter {args.jitter} ps, miss {args.miss}, taps {args.taps}, span {args.span} ppm, "
          f"{args.trials} trials; errors in ppb, n is the passes from the coarse winner to the final")
    print("dwell  offset  pilots  kappa  pos_ps  bias_ps  formula_n1 |  n  share     rms   q999  "
          "q9999     max  q999/rms")
    passes = -(-(2 * min(args.span, 27) + 1) // 8)
    for dwell in args.dwell:
        rms, count, kappa, position_ps, bias_ps = formula(dwell, args.jitter, args.miss, 1,
                                                          args.overhead)
        for offset in args.offset:
            errors, winners = monte_carlo(rng, args.trials, dwell, args.span, offset,
                                          args.jitter, args.miss, args.taps, args.overhead)
            apart = passes - winners
            head = (f"{dwell:5.0f}  {offset:6.2f}  {count:6.1f}  {kappa:5.3f}  {position_ps:6.2f}  "
                    f"{bias_ps:7.2f}  {rms:10.1f}")
            groups = [("all", np.ones(len(errors), dtype=bool))] if passes > 1 else []
            groups += [(str(n), apart == n) for n in np.unique(apart)]
            for label, chosen in groups:
                magnitude = np.abs(errors[chosen])
                mc_rms = math.sqrt(np.mean(magnitude ** 2))
                q999 = np.quantile(magnitude, 0.999)
                q9999 = np.quantile(magnitude, 0.9999)
                print(f"{head} | {label:>3}  {np.mean(chosen):5.3f}  {mc_rms:6.1f}  {q999:5.0f}  "
                      f"{q9999:5.0f}  {magnitude.max():6.0f}  {q999 / mc_rms:8.2f}", flush=True)
                head = " " * len(head)
    return 0


if __name__ == "__main__":
    sys.exit(main())
