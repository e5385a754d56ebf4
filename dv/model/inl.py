#!/usr/bin/env python3
"""INL and RMS error of code-density tables against the true times of the delay lines."""

import argparse
import sys
import time

import numpy as np
from scipy import stats

from datapath import FINE, code_density_table
from stimulus import TICKS_PER_CYCLE, TICKS_PER_U, make_taps

U_PS = 1e12 / 384e6 / FINE
INL_TARGET_PS = 4.0
RMS_MARGIN_PS = 1.0


def line_bins(delays):
    """Width in ticks of the bin of every table address on one line, and the mean elapsed time
    past D_0 of a hit in it, in fine units. Elapsed times are whole ticks, uniform in
    (D_0, D_0 + P], and address a holds the codes a + 1 (and 0 for address 0)."""
    low = np.asarray(delays, dtype=np.int64)
    first = int(low[0])
    end = first + TICKS_PER_CYCLE
    high = np.minimum(np.append(low[1:], end), end)
    width = np.maximum(high - low, 0)
    centre = ((low + high + 1) / 2.0 - first) / TICKS_PER_U
    return width, centre


def line_figures(delays, table):
    """Figures of one table on its line, in ps. The error of a code is the mean timestamp
    error of its hits against their true times with SKEW = -D_0. The INL is the largest error
    less the line's mean error, as the unit bench measures it, and inl_d0 the largest error
    as it stands. rms is the RMS error of a hit, and bound that of a table holding every bin's
    centre."""
    width, centre = line_bins(delays)
    used = width > 0
    weight = width / float(TICKS_PER_CYCLE)
    error = centre - np.asarray(table, dtype=np.float64)
    mean = float((weight * error).sum())
    spread = (width.astype(np.float64) ** 2 - 1.0) / 12.0 / float(TICKS_PER_U) ** 2
    return {
        "inl": float(np.abs(error - mean)[used].max()) * U_PS,
        "inl_d0": float(np.abs(error)[used].max()) * U_PS,
        "mean": mean * U_PS,
        "rms": float(np.sqrt((weight * (spread + error ** 2)).sum())) * U_PS,
        "bound": float(np.sqrt((weight * spread).sum())) * U_PS,
    }


def measure(seed, lines, hits_log2, spread, span_min, span_max):
    """Figures of the given number of lines, ten at a time from the model's line generator."""
    rng = np.random.default_rng(seed)
    total = 1 << hits_log2
    rows = []
    while len(rows) < lines:
        for delays in make_taps(rng, spread, span_min, span_max, rng):
            width, _ = line_bins(delays)
            # The counts of H uniform hits have the multinomial distribution of the bin
            # widths, so they are drawn in one step rather than hit by hit
            histogram = rng.multinomial(total, width / float(TICKS_PER_CYCLE))
            rows.append(line_figures(delays, code_density_table(histogram, hits_log2)))
    return rows[:lines]


def interval(count, trials, level=0.95):
    """Clopper-Pearson interval of a rate."""
    tail = (1.0 - level) / 2.0
    low = stats.beta.ppf(tail, count, trials - count + 1) if count > 0 else 0.0
    high = stats.beta.ppf(1.0 - tail, count + 1, trials - count) if count < trials else 1.0
    return low, high


def summary(name, values, trials):
    over = int(np.count_nonzero(values > INL_TARGET_PS))
    low, high = interval(over, trials)
    worst = int(np.argmax(values))
    print("FIGURE %s lines=%d over_%g_ps=%d rate=%.3f%% ci95=%.3f%%..%.3f%% mean_ps=%.3f "
          "p99_ps=%.3f worst_ps=%.3f worst_line=%d"
          % (name, trials, INL_TARGET_PS, over, 100.0 * over / trials, 100.0 * low, 100.0 * high,
             values.mean(), np.percentile(values, 99), values[worst], worst))
    return over


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lines", type=int, default=100000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--hits-log2", type=int, default=20)
    parser.add_argument("--spread", type=float, default=0.4, help="tap spread, +/- of the mean")
    parser.add_argument("--span-min", type=float, default=1.1, help="shortest line, in periods")
    parser.add_argument("--span-max", type=float, default=1.4, help="longest line, in periods")
    args = parser.parse_args()
    if args.lines < 1 or not 8 <= args.hits_log2 <= 24:
        parser.error("need at least one line and HITS_LOG2 of 8 to 24")

    started = time.monotonic()
    rows = measure(args.seed, args.lines, args.hits_log2, args.spread, args.span_min,
                   args.span_max)
    figures = {key: np.array([row[key] for row in rows]) for key in rows[0]}
    print("%d lines of +/-%g%% taps spanning %g to %g P, seed %d, 2^%d hits each"
          % (args.lines, 100 * args.spread, args.span_min, args.span_max, args.seed,
             args.hits_log2))
    missed = summary("inl", figures["inl"], args.lines)
    missed_d0 = summary("inl_d0", figures["inl_d0"], args.lines)
    excess = figures["rms"] - figures["bound"]
    centred = np.sqrt(np.maximum(figures["rms"] ** 2 - figures["mean"] ** 2, 0.0))
    centred -= figures["bound"]
    over = int(np.count_nonzero(excess > RMS_MARGIN_PS))
    low, high = interval(over, args.lines)
    worst = int(np.argmax(excess))
    print("FIGURE rms lines=%d over_%g_ps=%d rate=%.3f%% ci95=%.3f%%..%.3f%% worst_excess_ps=%.3f "
          "rms_ps=%.3f bound_ps=%.3f worst_line=%d mean_excess_ps=%.3f centred_worst_ps=%.3f"
          % (args.lines, RMS_MARGIN_PS, over, 100.0 * over / args.lines, 100.0 * low,
             100.0 * high, excess[worst], figures["rms"][worst], figures["bound"][worst], worst,
             excess.mean(), centred.max()))
    print("%.1f s" % (time.monotonic() - started))

    failed = False
    if missed or missed_d0:
        print("MISS: |INL| above %g ps on %d of %d lines against the true times, on %d with "
              "the mean error taken out" % (INL_TARGET_PS, missed_d0, args.lines, missed))
        failed = True
    if over:
        print("MISS: RMS more than %g ps above the bound on %d of %d lines"
              % (RMS_MARGIN_PS, over, args.lines))
        failed = True
    if not failed:
        print("PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
