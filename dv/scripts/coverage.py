#!/usr/bin/env python3
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path



def fail(message):
    print(f"coverage: FAILED: {message}")
    sys.exit(1)


def expand_lines(spec, first):
    if not spec:
        return [first]
    lines = []
    for part in spec.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    points = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{path}:{number}: unparsed line: {text[:80]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if "f" not in fields or "l" not in fields or "t" not in fields:
            fail(f"{path}:{number}: point without file, line or type")
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def read_exclusions(path):
    rules = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 4 or not all(parts):
            fail(f"{path}:{number}: expected 'files | from | to | reason'")
        rules.append((number, *parts))
    return rules


def excluded_lines(rules, files):
    excluded = defaultdict(set)
    for number, pattern, start, end, _ in rules:
        matched = False
        for name in files:
            if not fnmatch.fnmatch(name, pattern):
                continue
            source = Path(name).read_text().splitlines()
            inside = False
            for index, text in enumerate(source, 1):
                if not inside and start in text:
                    inside = True
                    matched = True
                    begin = index
                if inside:
                    excluded[name].add(index)
                    if end in text and (index > begin or start == end):
                        inside = False
        if not matched:
            fail(f"exclusion on line {number} matches no RTL line")
    return excluded


def cover_name(point):
    if point["t"] == "covergroup":
        return point.get("h", "?")
    return point.get("o") or f"{point['f']}:{point['l']}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, type=Path)
    parser.add_argument("--exclusions", required=True, type=Path)
    parser.add_argument("--rtl", required=True, type=Path)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--known", type=Path, help="known-issues list of make test")
    parser.add_argument("--results", type=Path, help="result folder of make test")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    # KNOWN ISSUES
    # A listed test that failed by $fatal wrote no data file and is left out by name. A coverage line
    # in the list turns a figure under the threshold into a reported miss.
    known = {}
    if args.known:
        for text in args.known.read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                name, _, reason = text.partition(" ")
                known[name] = reason

    # DATA FILES
    files = []
    for test in args.tests:
        path = args.data / f"{test}.dat"
        result = args.results / test if args.results else None
        if not path.is_file() and test in known and result and result.is_file() \
                and result.read_text().strip() == "FAIL":
            print(f"coverage: {test} left out, it failed as a listed known issue and wrote no data")
            continue
        if not path.is_file():
            fail(f"no data file for {test} ({path})")
        if not any(text.startswith("C '") for text in path.read_text().splitlines()):
            fail(f"{test} wrote no coverage points")
        files.append(str(path))

    merged = args.data / "merged.dat"
    for command in (
        ["verilator_coverage", "--write", str(merged)] + files,
        ["verilator_coverage", "--write-info", str(args.data / "merged.info"), str(merged)],
        ["verilator_coverage", "--annotate", str(args.data / "annotate"), "--annotate-min", "1",
         str(merged)],
    ):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            fail(f"{' '.join(command[:2])}: {result.stderr.strip()[:200]}")
    points = read_points(merged)

    # SHIPPED RTL AND EXCLUSIONS
    shipped = [line.strip() for line in args.rtl.read_text().splitlines()
               if line.strip().startswith("rtl/")]
    excluded = excluded_lines(read_exclusions(args.exclusions), shipped)

    lines = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    for point in points:
        name = point["f"]
        if name not in shipped or point["t"] not in ("line", "branch"):
            continue
        first = int(point["l"])
        for line in expand_lines(point.get("S"), first):
            if line not in excluded[name]:
                lines[name][line] = lines[name].get(line, 0) + point["count"]
        # Branches are Verilator's own if, else and ternary points plus every case item.
        is_branch = point["t"] == "branch" or (point["t"] == "line" and point.get("o") == "case")
        if is_branch and first not in excluded[name]:
            branches[name][0] += point["count"] > 0
            branches[name][1] += 1

    # PER-FILE FIGURES
    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    totals = [0, 0, 0, 0]
    low = []
    missing = []
    for name in shipped:
        line_hit = sum(count > 0 for count in lines[name].values())
        line_total = len(lines[name])
        branch_hit, branch_total = branches[name]
        if line_total == 0 and branch_total == 0:
            # A package or a module of instances and assigns only has no points. Any other module
            # without points was never elaborated.
            source = Path(name).read_text()
            if re.search(r"^module ", source, re.M) and re.search(r"\balways", source):
                print(f"{name:44} no coverage points")
                missing.append(name)
            elif re.search(r"^module ", source, re.M):
                print(f"{name:44} instances and assigns only, no points")
            continue
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        print(f"{name:44} {line_hit:6}/{line_total:<6} {line_pct:6.1f} "
              f"{branch_hit:6}/{branch_total:<6} {branch_pct:6.1f}")
        if min(line_pct, branch_pct) < args.threshold:
            low.append(name)
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"{'total':44} {totals[0]:6}/{totals[1]:<6} {line_pct:6.1f} "
          f"{totals[2]:6}/{totals[3]:<6} {branch_pct:6.1f}")
    for name in low:
        print(f"below {args.threshold:.0f}%: {name}")

    # COVER POINTS
    # A bound cover point has one instance per bound module instance (both lanes, unit tests). It
    # counts as hit when any instance was hit.
    covers = [point for point in points if point["t"] in ("user", "covergroup")]
    hits = {}
    for point in sorted(covers, key=lambda p: (p["f"], int(p["l"]), p.get("h", ""))):
        name = cover_name(point)
        hits[name] = hits.get(name, 0) + point["count"]
    print(f"\n{'cover point':56} {'hits':>10}")
    for name, count in hits.items():
        print(f"{name:56} {count:10}")
    unhit_names = [name for name, count in hits.items() if count == 0]
    unhit = len(unhit_names)
    for name in unhit_names:
        print(f"never hit: {name}")

    status = []
    if missing:
        status.append(f"{len(missing)} RTL files without coverage points")
    if line_pct < args.threshold:
        status.append(f"line coverage {line_pct:.1f}% under {args.threshold:.0f}%")
    if branch_pct < args.threshold:
        status.append(f"branch coverage {branch_pct:.1f}% under {args.threshold:.0f}%")
    if not covers:
        status.append("no cover points in the data")
    if unhit:
        status.append(f"{unhit} cover points never hit")
    if status and missing == [] and covers and "coverage" in known:
        print(f"coverage: MISSED ({', '.join(status)}), a listed known issue: {known['coverage']}")
        return
    if status:
        fail(", ".join(status))
    print("coverage: passed")


if __name__ == "__main__":
    main()
