#!/usr/bin/env python3
"""Sum the residence-time figures of the tc_residence runs and check the target.

Each run prints one RESIDENCE line per port pair and a total line. The union of the runs must
hold at least 10,000 checked event messages, cover the six port pairs at 1000 and 100 Mb/s,
keep every error within 6 ns and the mean within 1 ns. A run listed in the test list whose log
or figures are missing is a failure. While a tc_residence line of the test list is marked
"known", a failure is reported as a known issue and the exit status stays 0.

With --only, the union is taken over the tc_residence runs named in that file. It must still
cover the six pairs at both speeds and keep the error and mean limits, and its count must reach
the sum of the runs' own MIN_CHECKS instead of 10,000, which only the union of every line meets.
"""

import argparse
import pathlib
import re
import sys

PAIRS = ["A->B", "B->A", "A->C", "B->C", "C->A", "C->B"]
SPEEDS = [1000, 100]
MIN_COUNT = 10000
ERROR_LIMIT_NS = 6.0
MEAN_LIMIT_NS = 1.0
PATTERN = re.compile(
    r"^RESIDENCE (\S+) speed (\d+) pair (\S+) count (\d+) sum_ns (\S+) max_ns (\S+) mean_ns (\S+)"
)


def listed_runs(test_list):
    """Expect value and promised minimum count of each tc_residence line."""
    runs = {}
    for line in pathlib.Path(test_list).read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0].startswith("tc_residence"):
            checks = [int(word.split("=")[1]) for word in words[4:] if word.startswith("+MIN_CHECKS=")]
            runs[words[0]] = (words[3], checks[0] if checks else 0)
    return runs


def picked_names(path):
    names = set()
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split("#")[0].split()
        if words:
            names.add(words[0])
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("results", help="folder holding one folder per run")
    parser.add_argument("test_list", help="the test list")
    parser.add_argument("--only", help="file of the test names that were run (default every line)")
    args = parser.parse_args()

    runs = listed_runs(args.test_list)
    min_count = MIN_COUNT
    if args.only:
        picked = picked_names(args.only)
        runs = {name: value for name, value in runs.items() if name in picked}
        min_count = sum(value[1] for value in runs.values())
    problems = []
    if not runs:
        problems.append("no tc_residence run in the test list")
    totals = {}
    for name in sorted(runs):
        log = pathlib.Path(args.results) / name / "sim.log"
        if not log.exists():
            problems.append(f"{name}: no log")
            continue
        found = 0
        for line in log.read_text(errors="replace").splitlines():
            match = PATTERN.match(line)
            if not match:
                continue
            found += 1
            speed = int(match.group(2))
            pair = match.group(3)
            count = int(match.group(4))
            total = totals.setdefault((speed, pair), [0, 0.0, 0.0])
            total[0] += count
            total[1] += float(match.group(5))
            total[2] = max(total[2], float(match.group(6)))
        if found == 0:
            problems.append(f"{name}: no residence figures in its log")

    count = sum(value[0] for value in totals.values())
    error_sum = sum(value[1] for value in totals.values())
    worst = max([value[2] for value in totals.values()], default=0.0)
    print("speed  pair  count  mean_ns  max_ns")
    for speed in SPEEDS:
        for pair in PAIRS:
            value = totals.get((speed, pair))
            if value is None or value[0] == 0:
                problems.append(f"no event message checked on {pair} at {speed} Mb/s")
                continue
            print(f"{speed:5d}  {pair}  {value[0]:5d}  {value[1] / value[0]:7.3f}  {value[2]:6.3f}")
    mean = error_sum / count if count else 0.0
    print(f"union of {len(runs)} runs: {count} event messages, mean {mean:.3f} ns, "
          f"max {worst:.3f} ns (target within {ERROR_LIMIT_NS} ns, mean within {MEAN_LIMIT_NS} ns, "
          f"at least {min_count})")
    if min_count != MIN_COUNT:
        print(f"ptp_residence: {len(runs)} runs of the test list, so the count target is their own "
              f"{min_count}; the {MIN_COUNT} of the union of every run is not checked here")
    if count < min_count:
        problems.append(f"{count} event messages, fewer than {min_count}")
    if worst > ERROR_LIMIT_NS:
        problems.append(f"largest error {worst:.3f} ns exceeds {ERROR_LIMIT_NS} ns")
    if abs(mean) > MEAN_LIMIT_NS:
        problems.append(f"mean error {mean:.3f} ns exceeds {MEAN_LIMIT_NS} ns")

    for text in problems:
        print(f"ptp_residence: {text}")
    if not problems:
        print("ptp_residence: target met")
        return 0
    if any(expect == "known" for expect, _ in runs.values()):
        print("ptp_residence: target not met, listed as a known issue")
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
