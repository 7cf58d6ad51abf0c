#!/usr/bin/env python3
"""Write the test list lines of the seed sweep.

Each line of the sweep file names a line of the test list and a range of seeds.
Every seed gives a copy of that line named NAME_sSEED, with the seed column and
any +SEED plusarg set to the new seed. A seed whose copy already has its own line
in the test list (a failing seed kept there as "known") is left to that line.
"""
import argparse
import pathlib
import sys


def lines_of(path: pathlib.Path):
    for line in path.read_text().splitlines():
        words = line.split("#")[0].split()
        if words:
            yield words


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("sweep", type=pathlib.Path, help="the sweep file: test, first seed, last seed")
    parser.add_argument("test_list", type=pathlib.Path, help="the test list")
    parser.add_argument("--out", type=pathlib.Path, required=True, help="test list to write")
    args = parser.parse_args()

    tests = {words[0]: words for words in lines_of(args.test_list)}
    out = ["# name  top  seed  expect  plusargs, from the seed sweep"]
    problems = []
    left = 0
    for words in lines_of(args.sweep):
        if len(words) != 3 or not words[1].isdigit() or not words[2].isdigit():
            problems.append(f"unparsed sweep line: {' '.join(words)}")
            continue
        name, first, last = words[0], int(words[1]), int(words[2])
        line = tests.get(name)
        if line is None:
            problems.append(f"{name} is not in {args.test_list}")
            continue
        if last < first:
            problems.append(f"{name}: empty seed range {first} to {last}")
            continue
        top, plusargs = line[1], line[4:]
        for seed in range(first, last + 1):
            copy = f"{name}_s{seed}"
            if copy in tests:
                left += 1
                continue
            extra = [f"+SEED={seed}" if word.startswith("+SEED=") else word for word in plusargs]
            out.append(" ".join([copy, top, str(seed), "pass", *extra]))

    for text in problems:
        print(f"seed_list: {text}")
    if problems:
        return 1
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(out) + "\n")
    print(f"seed_list: {len(out) - 1} runs written to {args.out}"
          + (f", {left} left to their own lines of the test list" if left else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
