#!/usr/bin/env python3

import argparse
import math
import re
import sys

import numpy as np

STRATUM = re.compile(
    r"^STRATUM d (\d+) k (\d+) locations (\d+) rounds (\d+) experiments (\d+) rtl (\d+) model (\d+)"
)


def binomial(n, k, p):
    if k < 0 or k > n:
        return 0.0
    log = math.lgamma(n + 1) - math.lgamma(k + 1) - math.lgamma(n - k + 1)
    return math.exp(log + k * math.log(p) + (n - k) * math.log1p(-p))


def read_logs(paths):
    strata = {}
    problems = []
    for path in paths:
        with open(path) as log:
            text = log.read()
        if not re.search(r"^TEST PASSED", text, re.M):
            problems.append(f"{path}: the run did not pass")
        for line in text.splitlines():
            match = STRATUM.match(line)
            if not match:
                continue
            d, k, n, rounds, runs, rtl, model = map(int, match.groups())
            entry = strata.setdefault(d, {"locations": n, "rounds": rounds, "k": {}})
            old_runs, old_rtl, old_model = entry["k"].get(k, (0, 0, 0))
            entry["k"][k] = (old_runs + runs, old_rtl + rtl, old_model + model)
    return strata, problems


# Stratum 0 has no fault and never fails. The interval samples each stratum's failure fraction from
# the beta laws behind the Clopper-Pearson bounds (Beta(x, N-x+1) low, Beta(x+1, N-x) high) and takes
# the 2.5th and 97.5th percentiles of the weighted sums. Strata not run count as always failing.
def combine(entry, p, samples, rng):
    n = entry["locations"]
    ks = sorted(k for k in entry["k"] if k > 0)
    weights = np.array([binomial(n, k, p) for k in ks])
    runs = np.array([entry["k"][k][0] for k in ks], dtype=float)
    fails = np.array([entry["k"][k][1] for k in ks], dtype=float)
    point = float(np.sum(weights * fails / runs))
    shape = (len(ks), samples)
    lower = np.where(fails[:, None] > 0, rng.beta(np.maximum(fails, 1)[:, None],
                                                   (runs - fails + 1)[:, None], shape), 0.0)
    upper = rng.beta((fails + 1)[:, None], np.maximum(runs - fails, 1)[:, None], shape)
    low = np.percentile(weights @ lower, 2.5)
    high = np.percentile(weights @ upper, 97.5)
    missing = [k for k in range(1, ks[-1]) if k not in entry["k"]]
    tail = 1.0 - sum(binomial(n, k, p) for k in range(ks[-1] + 1))
    tail += sum(binomial(n, k, p) for k in missing)
    return point, float(low), float(high) + max(tail, 0.0), missing


def main():
    parser = argparse.ArgumentParser(description="Logical failures per round from threshold strata")
    parser.add_argument("logs", nargs="+")
    parser.add_argument("--p", type=float, default=0.001, help="physical error rate per location")
    parser.add_argument("--samples", type=int, default=200_000)
    args = parser.parse_args()

    strata, problems = read_logs(args.logs)
    rng = np.random.default_rng(1)
    results = {}
    for d in sorted(strata):
        entry = strata[d]
        n, rounds = entry["locations"], entry["rounds"]
        print(f"d = {d}: {rounds} rounds, {n} fault locations, {n * args.p:.2f} faults expected")
        print("  k  weight      experiments  rtl  model  failure fraction")
        for k in sorted(entry["k"]):
            runs, rtl, model = entry["k"][k]
            print(f"  {k:<2} {binomial(n, k, args.p):.4e}  {runs:>11}  {rtl:>3}  {model:>5}  {rtl / runs:.4f}")
            if rtl != model:
                problems.append(f"d = {d} k = {k}: {rtl} failures in the design, {model} in the model")
        point, low, high, missing = combine(entry, args.p, args.samples, rng)
        if missing:
            print(f"  strata {missing} not run, counted as always failing")
        results[d] = (point / rounds, low / rounds, high / rounds)
        print(f"  per round: {point / rounds:.3e} (95% interval {low / rounds:.3e} to {high / rounds:.3e})")

    distances = sorted(results)
    falling = all(results[a][0] > results[b][0] for a, b in zip(distances, distances[1:]))
    separated = all(results[a][1] > results[b][2] for a, b in zip(distances, distances[1:]))
    print("point estimates fall with distance: " + ("yes" if falling else "no"))
    print("intervals separate the distances: " + ("yes" if separated else "no"))
    for problem in problems:
        print("ERROR " + problem)
    if not falling:
        problems.append("point estimates do not fall with distance")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
