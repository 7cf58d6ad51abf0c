#!/usr/bin/env python3
"""Collect the per-test results of a test run and print the closing tally."""
import argparse
import pathlib
import sys


def names_of(path: pathlib.Path):
    """Test names of a list file, one a line, with comments and blank lines left out."""
    names = []
    for line in path.read_text().splitlines():
        words = line.split("#")[0].split()
        if words:
            names.append(words[0])
    return names


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out_dir", type=pathlib.Path, help="folder holding one folder per test")
    parser.add_argument("test_list", type=pathlib.Path, help="the test list")
    parser.add_argument("--only", type=pathlib.Path,
                        help="file of the test names that were run (default every line)")
    args = parser.parse_args()

    listed = []
    for line in args.test_list.read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            listed.append((words[0], words[3]))

    unknown = []
    if args.only is not None:
        picked = names_of(args.only)
        expects = dict(listed)
        unknown = [name for name in picked if name not in expects]
        listed = [(name, expects[name]) for name in picked if name in expects]

    passed = failed = known_failing = 0
    for name, expect in listed:
        result = args.out_dir / name / "result"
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
    for name in unknown:
        failed += 1
        print(f"{'NOLINE':8} {name:40} {'-':6} {'-':>5} s  (named in {args.only}, not in {args.test_list})")

    if known_failing:
        print(f"{known_failing} listed known issue(s) failing, as the README states")
    print(f"test: {passed} passed, {failed} failed")
    return 0 if failed == 0 and listed else 1


if __name__ == "__main__":
    sys.exit(main())
