#!/usr/bin/env python3

import argparse
import math
import re
import sys

import numpy as np

STRATUM = re.compile(
    r"^STRATUM d (\d+) k (\d+) locations (\d+) rounds (\d+) experiments (\d+) rtl (\d+) model (\d+)"
)
FAILED = re.compile(r"^FAILED d (\d+) k \d+ patch \d+ first round \d+:(.*)")


def binomial(n, k, p):
    if k < 0 or k > n:
        return 0.0
    log = math.lgamma(n + 1) - math.lgamma(k + 1) - math.lgamma(n - k + 1)
    return math.exp(log + k * math.log(p) + (n - k) * math.log1p(-p))


def read_logs(paths):
    strata = {}
    problems = []
    failed = []
    for path in paths:
        with open(path) as log:
            text = log.read()
        if not re.search(r"^TEST PASSED", text, re.M):
            problems.append(f"{path}: the run did not pass")
        for line in text.splitlines():
            if FAILED.match(line):
                failed.append(line)
            match = STRATUM.match(line)
            if not match:
                continue
            d, k, n, rounds, runs, rtl, model = map(int, match.groups())
            entry = strata.setdefault(d, {"locations": n, "rounds": rounds, "k": {}})
            old_runs, old_rtl, old_model = entry["k"].get(k, (0, 0, 0))
            entry["k"][k] = (old_runs + runs, old_rtl + rtl, old_model + model)
    return strata, problems, failed


# A Z flip and an outcome flip of an X plaquette (type 0) lie on one graph, an X flip and a type 1
# outcome flip on the other. A failure with at most (d - 1)/2 faults on each graph breaks the guarantee.
def small_failures(failed):
    small = []
    for line in failed:
        match = FAILED.match(line)
        d, faults = int(match.group(1)), match.group(2).split()
        z = sum(":Z(" in f or ":M(0," in f for f in faults)
        if max(z, len(faults) - z) <= (d - 1) // 2:
            small.append(line)
    return small


# Stratum 0 has no fault and never fails. Every stratum's failure fraction is drawn from its Jeffreys
# posterior Beta(x + 1/2, N - x + 1/2), taken as 0 for the lower bound of a stratum with no failure,
# and the interval is the 2.5th and 97.5th percentiles of the weighted sums. We dropped the
# Clopper-Pearson laws used before (Beta(1, N) for the upper bound of a stratum with no failure)
# because the rate's upper bound is set by those strata, and their worst-case draws put it about 1.5
# times higher than needed for 95% coverage. Strata not run count as always failing in the upper bound.
# Strata up to entry["zero"] are taken as never failing, on the decoder's guarantee.
def draws(entry, p, samples, rng, scale=1.0):
    n = entry["locations"]
    zero = entry.get("zero", 0)
    ks = sorted(k for k in entry["k"] if k > zero)
    weights = np.array([binomial(n, k, p) for k in ks])
    runs = np.array([entry["k"][k][0] for k in ks], dtype=float) * scale
    fails = np.array([entry["k"][k][1] for k in ks], dtype=float) * scale
    point = float(np.sum(weights * fails / runs))
    fraction = rng.beta((fails + 0.5)[:, None], (runs - fails + 0.5)[:, None], (len(ks), samples))
    lower = np.where(fails[:, None] > 0, fraction, 0.0)
    last = ks[-1] if ks else zero
    missing = [k for k in range(zero + 1, last) if k not in entry["k"]]
    tail = 1.0 - sum(binomial(n, k, p) for k in range(last + 1))
    tail += sum(binomial(n, k, p) for k in missing)
    return point, weights @ lower, weights @ fraction + max(tail, 0.0), missing


def combine(entry, p, samples, rng, scale=1.0):
    point, lower, upper, missing = draws(entry, p, samples, rng, scale)
    return point, float(np.percentile(lower, 2.5)), float(np.percentile(upper, 97.5)), missing


# Experiments that would separate two distances, if every stratum of both ran `scale` times as often
# and kept its failure fraction. Returns the smallest power-of-two-halves scale that separates them.
def separating_scale(low_entry, high_entry, p, samples, rng):
    for step in range(0, 41):
        scale = 2.0 ** (step / 2)
        _, low, _, _ = combine(low_entry, p, samples, rng, scale)
        _, _, high, _ = combine(high_entry, p, samples, rng, scale)
        if low / low_entry["rounds"] > high / high_entry["rounds"]:
            return scale
    return None


def main():
    parser = argparse.ArgumentParser(description="Logical failures per round from threshold strata")
    parser.add_argument("logs", nargs="+")
    parser.add_argument("--p", type=float, default=0.001, help="physical error rate per location")
    parser.add_argument("--samples", type=int, default=200_000)
    parser.add_argument("--guarantee", action="store_true",
                        help="take strata 1 to (d - 1)/2 as never failing")
    args = parser.parse_args()

    strata, problems, failed = read_logs(args.logs)
    if args.guarantee:
        for d in strata:
            strata[d]["zero"] = (d - 1) // 2
        for line in small_failures(failed):
            problems.append("at most (d - 1)/2 faults of each type: " + line)
    rng = np.random.default_rng(1)
    results = {}
    for d in sorted(strata):
        entry = strata[d]
        n, rounds, zero = entry["locations"], entry["rounds"], entry.get("zero", 0)
        print(f"d = {d}: {rounds} rounds, {n} fault locations, {n * args.p:.2f} faults expected")
        print("  k  weight      experiments  rtl  model  failure fraction")
        for k in sorted(entry["k"]):
            runs, rtl, model = entry["k"][k]
            print(f"  {k:<2} {binomial(n, k, args.p):.4e}  {runs:>11}  {rtl:>3}  {model:>5}  {rtl / runs:.4f}")
            if rtl != model:
                problems.append(f"d = {d} k = {k}: {rtl} failures in the design, {model} in the model")
            if k <= zero and (rtl or model):
                problems.append(f"d = {d} k = {k}: a failure at or below (d - 1)/2 faults")
        if zero:
            print(f"  strata 1 to {zero} taken as 0 on the decoder's guarantee")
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
    for a, b in zip(distances, distances[1:]):
        _, _, sums_a, _ = draws(strata[a], args.p, args.samples, rng)
        _, _, sums_b, _ = draws(strata[b], args.p, args.samples, rng)
        order = float(np.mean(sums_a / strata[a]["rounds"] > sums_b / strata[b]["rounds"]))
        print(f"d = {a} above d = {b} with posterior probability {order:.4f}")
        if results[a][1] > results[b][2]:
            continue
        scale = separating_scale(strata[a], strata[b], args.p, args.samples // 10, rng)
        runs = {d: sum(r for k, (r, _, _) in strata[d]["k"].items() if k > strata[d].get("zero", 0))
                for d in (a, b)}
        if scale is None:
            print(f"d = {a} and {b}: not separated by 10^6 times the experiments, or no failure seen")
        else:
            print(f"d = {a} and {b}: separated at about {scale:.1f} times the experiments, "
                  f"{scale * runs[a]:.0f} at d = {a} and {scale * runs[b]:.0f} at d = {b}, "
                  "if the failure fractions hold")
    if args.guarantee:
        print("the rates rest on the guarantee that every fault set of weight up to (d - 1)/2 in a "
              "window is corrected")
    for problem in problems:
        print("ERROR " + problem)
    if not falling:
        problems.append("point estimates do not fall with distance")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
