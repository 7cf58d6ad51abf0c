#!/usr/bin/env python3
"""Draw RTL lines with shuf and give each one fault from a fixed operator list.

The draw is made once and its table committed before any mutant runs. Later
draws only append rows, numbered after the last one.
"""
import argparse
import pathlib
import re
import subprocess
import sys

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<![<])<(?![<=])", "<="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|state|_en\b|start|done|busy|flush|drop|hold")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"assert|a_\w+\s*:|assume|cover|\$)")


def candidates(files):
    rows = []
    for path in files:
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "`ifndef SYNTHESIS" in text:
                in_assert = True
            if in_assert:
                if "`endif" in text:
                    in_assert = False
                continue
            if SKIP.match(text):
                continue
            code = text.split("//")[0]
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    new = re.sub(pattern, replacement, code, count=1)
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((str(path), number, code.strip(), new.strip(), kind))
                    break
    return rows


def shuf(lines, count, seed_file):
    if not lines or count <= 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-file", default="dv/mutants/draw.py")
    parser.add_argument("files", nargs="+", type=pathlib.Path)
    args = parser.parse_args()

    rows = candidates(args.files)
    keyed = {f"{r[0]}:{r[1]}": r for r in rows}
    control = [k for k, r in keyed.items() if r[4] == "control"]
    data = [k for k, r in keyed.items() if r[4] == "data"]
    drawn = shuf(control, args.count // 2, args.seed_file) + shuf(data, args.count - args.count // 2,
                                                                  args.seed_file)
    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    numbers = [int(line.split("\t")[0][1:]) for line in existing if line and not line.startswith("#")]
    first = max(numbers, default=0) + 1
    with table.open("a") as handle:
        if not existing:
            handle.write("# Deliberate test bugs: each row is a one-line fault planted in a copy of the RTL.\n")
            handle.write("# id\tfile\tline\tkind\told\tnew\ttest\n")
        for offset, key in enumerate(drawn):
            path, number, old, new, kind = keyed[key]
            handle.write(f"M{first + offset:02d}\t{path}\t{number}\t{kind}\t{old}\t{new}\tTBD\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
