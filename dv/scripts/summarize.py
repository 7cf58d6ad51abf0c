#!/usr/bin/env python3
"""Collect the per-test results of a test run and print the closing tally."""
import pathlib
import sys


def main() -> int:
    out_dir = pathlib.Path(sys.argv[1])
    listed = []
    for line in pathlib.Path(sys.argv[2]).read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            listed.append((words[0], words[3]))

    passed = failed = known_failing = 0
    for name, expect in listed:
        result = out_dir / name / "result"
        if result.exists():
            status, seconds = result.read_text().split()[2:4]
        else:
            status, seconds = "NORESULT", "-"
        if status == "PASS":
            passed += 1
        elif expect == "known":
            known_failing += 1
        else:
            failed += 1
        print(f"{status:8} {name:40} {expect:6} {seconds:>5} s")

    if known_failing:
        print(f"{known_failing} listed known issue(s) failing, as the README states")
    print(f"test: {passed} passed, {failed} failed")
    return 0 if failed == 0 and listed else 1


if __name__ == "__main__":
    sys.exit(main())
