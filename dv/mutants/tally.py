#!/usr/bin/env python3
"""Classify each mutant run and print the tally.

A mutant is killed only by a failing check at run time (a test error, a failed
assertion or the cycle watchdog). A build error or a wall-clock time-out is no
kill.

A row whose test is a listed known issue is planted but not run and is reported as
pending, which does not fail. A stale row (its line is gone) fails and is
never counted as killed.
"""
import argparse
import pathlib
import re
import sys

RUNTIME_FAIL = re.compile(r"FAILED|ERROR:|ProcAssertFail|watchdog", re.IGNORECASE)
BUILD_FAIL = re.compile(r":\d+: error:|: syntax error")


def classify(run_dir: pathlib.Path) -> str:
    if (run_dir / "notest").exists():
        return "norun"
    if (run_dir / "stale").exists():
        return "stale"
    if (run_dir / "pending").exists():
        return "pending"
    results = list(run_dir.glob("tree/build/test/*/result"))
    if not results:
        return "norun"
    status = results[0].read_text().split()[2]
    log = (results[0].parent / "sim.log").read_text(errors="replace")
    if status == "PASS":
        return "survived"
    if BUILD_FAIL.search(log) and not RUNTIME_FAIL.search(log):
        return "nobuild"
    if RUNTIME_FAIL.search(log):
        return "killed"
    return "timeout"


def exemptions(table: pathlib.Path) -> dict:
    """Survivors proved equivalent or waived, from exempt.tsv beside the table."""
    path = table.with_name("exempt.tsv")
    if not path.exists():
        return {}
    result = {}
    for line in path.read_text().splitlines():
        if line and not line.startswith("#"):
            mutant_id, kind, reason = line.split("\t", 2)
            result[mutant_id] = (kind, reason)
    return result


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out_dir", type=pathlib.Path, help="folder holding one folder per row")
    parser.add_argument("table", type=pathlib.Path, help="the mutant table")
    parser.add_argument("--only", type=pathlib.Path,
                        help="file of the row ids that were run, one a line (default every row)")
    args = parser.parse_args()
    out_dir, table = args.out_dir, args.table
    rows = [line.split("\t") for line in table.read_text().splitlines()
            if line and not line.startswith("#")]
    if args.only is not None:
        picked = set(args.only.read_text().split())
        unknown = sorted(picked - {row[0] for row in rows})
        if unknown:
            print(f"mutants: {', '.join(unknown)} not in {table}")
            return 1
        print(f"mutants: {len(picked)} of {len(rows)} rows run")
        rows = [row for row in rows if row[0] in picked]
        if not rows:
            print("mutants: no row to run")
            return 0
    exempt = exemptions(table)
    waived = [mutant_id for mutant_id, (kind, _) in exempt.items() if kind == "waived"]
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most 2 allowed")
        return 1
    counts = {}
    for row in rows:
        verdict = classify(out_dir / row[0])
        if verdict == "survived" and row[0] in exempt:
            verdict = exempt[row[0]][0]
        counts[verdict] = counts.get(verdict, 0) + 1
        print(f"{row[0]}  {verdict:10} {row[6]:18} {row[1]}:{row[2]}  {row[4]}  ->  {row[5]}")
        run_dir = out_dir / row[0]
        if verdict == "pending":
            print(f"     pending: test {row[6]} is a listed known issue")
        elif verdict == "stale":
            print(f"     stale: {(run_dir / 'stale').read_text().strip()}, line gone")
        elif (run_dir / "notest").exists():
            print(f"     norun: test '{row[6]}' is not in the test list")
    print("mutants: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    return 0 if set(counts) <= {"killed", "equivalent", "waived", "pending"} else 1


if __name__ == "__main__":
    sys.exit(main())
