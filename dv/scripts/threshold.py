#!/usr/bin/env python3

import argparse
import math
import re
import sys

import numpy as np

STRATUM = re.compile(
    r"^STRATUM d (\d+) k (\d+) basis ([XZ]) locations (\d+) rounds (\d+) experiments (\d+) "
    r"rtl (\d+) model (\d+) measured rtl (\d+) model (\d+)"
)
FAILED = re.compile(r"^FAILED d (\d+) k \d+ basis ([XZ]) patch \d+ experiment \d+ first round \d+:(.*)")


def binomial(n, k, p):
    if k < 0 or k > n:
        return 0.0
    log = math.lgamma(n + 1) - math.lgamma(k + 1) - math.lgamma(n - k + 1)
    return math.exp(log + k * math.log(p) + (n - k) * math.log1p(-p))


# Per distance and k, summed over both bases: experiments, failures of the prepared type in the
# design and the model, flips of the measured type in the design and the model. The same per basis
# under "basis".
def read_logs(paths):
    strata = {}
    problems = []
    failed = []
    for path in paths:
        with open(path) as log:
            text = log.read()
        if not re.search(r"^TEST PASSED", text, re.M):
            problems.append(f"{path}: the run did not pass")
        if not re.search(r"^STRATUM ", text, re.M):
            problems.append(f"{path}: no stratum")
        for line in text.splitlines():
            if FAILED.match(line):
                failed.append(line)
            match = STRATUM.match(line)
            if not match:
                continue
            d, k = int(match.group(1)), int(match.group(2))
            basis = match.group(3)
            n, rounds = int(match.group(4)), int(match.group(5))
            counts = [int(x) for x in match.groups()[5:]]
            entry = strata.setdefault(d, {"locations": n, "rounds": rounds, "k": {},
                                          "basis": {"Z": {}, "X": {}}})
            for table in (entry["k"], entry["basis"][basis]):
                old = table.get(k, [0] * 5)
                table[k] = [a + b for a, b in zip(old, counts)]
    return strata, problems, failed


# A Z flip and an outcome flip of an X plaquette (type 0) lie on one graph, an X flip and a type 1
# outcome flip on the other. Basis Z prepares the Z plaquettes, basis X the X plaquettes. A failure
# with at most (d - 1)/2 faults on the prepared type's graph breaks the guarantee.
def small_failures(failed):
    small = []
    for line in failed:
        match = FAILED.match(line)
        d, basis, faults = int(match.group(1)), match.group(2), match.group(3).split()
        marks = (":X(", ":M(1,") if basis == "Z" else (":Z(", ":M(0,")
        if sum(any(m in f for m in marks) for f in faults) <= (d - 1) // 2:
            small.append(line)
    return small


# Stratum 0 has no fault and never fails. Every stratum's failure fraction is drawn from its Jeffreys
# posterior Beta(x + 1/2, N - x + 1/2), taken as 0 for the lower bound of a stratum with no failure,
# and the interval is the 2.5th and 97.5th percentiles of the weighted sums. We dropped the
# Clopper-Pearson laws used before (Beta(1, N) for the upper bound of a stratum with no failure)
# because the rate's upper bound is set by those strata, and their worst-case draws put it about 1.5
# times higher than needed for 95% coverage. Strata not run count as always failing in the upper bound.
# Strata up to entry["zero"] are taken as never failing, on the decoder's guarantee.
def draws(entry, p, samples, rng):
    n = entry["locations"]
    zero = entry.get("zero", 0)
    run = {k for k, counts in entry["k"].items() if counts[0] > 0}
    ks = sorted(k for k in run if k > zero)
    weights = np.array([binomial(n, k, p) for k in ks])
    runs = np.array([entry["k"][k][0] for k in ks], dtype=float)
    fails = np.array([entry["k"][k][1] for k in ks], dtype=float)
    point = float(np.sum(weights * fails / runs))
    fraction = rng.beta((fails + 0.5)[:, None], (runs - fails + 0.5)[:, None], (len(ks), samples))
    lower = np.where(fails[:, None] > 0, fraction, 0.0)
    last = ks[-1] if ks else zero
    missing = [k for k in range(zero + 1, last) if k not in run]
    tail = 1.0 - sum(binomial(n, k, p) for k in range(last + 1))
    tail += sum(binomial(n, k, p) for k in missing)
    return point, weights @ lower, weights @ fraction + max(tail, 0.0), missing


def combine(entry, p, samples, rng):
    point, lower, upper, missing = draws(entry, p, samples, rng)
    return point, float(np.percentile(lower, 2.5)), float(np.percentile(upper, 97.5)), missing


def overlap(a, b):
    return a[1] <= b[2] and b[1] <= a[2]


def main():
    parser = argparse.ArgumentParser(description="Logical failures per round from threshold strata")
    parser.add_argument("logs", nargs="+")
    parser.add_argument("--p", type=float, default=0.001, help="physical error rate per location")
    parser.add_argument("--samples", type=int, default=200_000)
    parser.add_argument("--guarantee", action="store_true",
                        help="take strata 1 to (d - 1)/2 as never failing")
    args = parser.parse_args()

    strata, problems, failed = read_logs(args.logs)
    for line in small_failures(failed):
        problems.append("at most (d - 1)/2 faults on the prepared type's graph: " + line)
    if args.guarantee:
        for d in strata:
            strata[d]["zero"] = (d - 1) // 2
    rng = np.random.default_rng(1)
    results = {}
    for d in sorted(strata):
        entry = strata[d]
        n, rounds, zero = entry["locations"], entry["rounds"], entry.get("zero", 0)
        print(f"d = {d}: {rounds} rounds, {n} fault locations, {n * args.p:.2f} faults expected")
        print("  k  weight      experiments  Z      X      rtl  model  failure fraction"
              "  measured flips rtl  model")
        for k in sorted(entry["k"]):
            runs, rtl, model, flips_rtl, flips_model = entry["k"][k]
            z_runs = entry["basis"]["Z"].get(k, [0])[0]
            x_runs = entry["basis"]["X"].get(k, [0])[0]
            print(f"  {k:<2} {binomial(n, k, args.p):.4e}  {runs:>11}  {z_runs:>5}  {x_runs:>5}  "
                  f"{rtl:>3}  {model:>5}  {rtl / max(runs, 1):<16.4f}  {flips_rtl:>18}  {flips_model:>5}")
            if rtl != model or flips_rtl != flips_model:
                problems.append(f"d = {d} k = {k}: {rtl} failures and {flips_rtl} measured flips in "
                                f"the design, {model} and {flips_model} in the model")
            if k <= (d - 1) // 2 and (rtl or model):
                problems.append(f"d = {d} k = {k}: a failure at or below (d - 1)/2 faults")
        if zero:
            print(f"  strata 1 to {zero} taken as 0 on the decoder's guarantee")
        point, low, high, missing = combine(entry, args.p, args.samples, rng)
        if missing:
            print(f"  strata {missing} not run, counted as always failing")
        results[d] = (point / rounds, low / rounds, high / rounds)
        print(f"  per round: {point / rounds:.3e} (95% interval {low / rounds:.3e} to {high / rounds:.3e})")
        for basis in ("Z", "X"):
            part = {"locations": n, "rounds": rounds, "zero": zero, "k": entry["basis"][basis]}
            if part["k"]:
                print(f"  basis {basis} alone: {combine(part, args.p, 1000, rng)[0] / rounds:.3e} per round")

        # Flips of the measured type, whose first window keeps the open bottom and has no guarantee
        flips = {"locations": n, "rounds": rounds,
                 "k": {k: [c[0], c[3]] for k, c in entry["k"].items()}}
        point, low, high, _ = combine(flips, args.p, args.samples, rng)
        print(f"  beside the rate, flips of the measured type: {sum(c[3] for c in entry['k'].values())}, "
              f"{point / rounds:.3e} per round (95% interval {low / rounds:.3e} to {high / rounds:.3e}, "
              "no stratum taken as 0)")

    # Equal point estimates, such as two distances without a failure, are not an error.
    distances = sorted(results)
    pairs = list(zip(distances, distances[1:]))
    rising = [(a, b) for a, b in pairs if results[b][0] > results[a][0]]
    falling = all(results[a][0] > results[b][0] for a, b in pairs)
    print("point estimates fall with distance: " + ("yes" if falling else "no"))
    for i, a in enumerate(distances):
        for b in distances[i + 1:]:
            state = "overlap" if overlap(results[a], results[b]) else "do not overlap"
            print(f"intervals of d = {a} and d = {b}: {state}")
    for a, b in pairs:
        _, _, sums_a, _ = draws(strata[a], args.p, args.samples, rng)
        _, _, sums_b, _ = draws(strata[b], args.p, args.samples, rng)
        order = float(np.mean(sums_a / strata[a]["rounds"] > sums_b / strata[b]["rounds"]))
        print(f"d = {a} above d = {b} with posterior probability {order:.4f}")
    if args.guarantee:
        print("the rates rest on the guarantee that every fault set of weight up to (d - 1)/2 in a "
              "window is corrected, the first window of the prepared type included")
    for a, b in rising:
        problems.append(f"the point estimate rises from d = {a} to d = {b}")
    for problem in problems:
        print("ERROR " + problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
