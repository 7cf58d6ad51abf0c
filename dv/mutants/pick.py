#!/usr/bin/env python3
"""Pick the mutant rows whose RTL file changed since the last full mutant run.

The commit of that run is read from the README, from the sentence "The last full
mutant run was on commit C." Every row is picked when the sentence or the commit
is missing, when git cannot compare it with the working tree, or when the mutant
table changed since. Otherwise a row is picked when its file differs from the
file at that commit, so no row is picked only when no file of the table changed.
"""
import argparse
import pathlib
import re
import subprocess
import sys

PHRASE = re.compile(r"The last full mutant run was on commit ([0-9a-f]{7,40})\b")


def changed_files(commit: str):
    """Files that differ between commit and the working tree, or None when git cannot tell."""
    try:
        subprocess.run(["git", "rev-parse", "--verify", "--quiet", f"{commit}^{{commit}}"],
                       capture_output=True, check=True)
        diff = subprocess.run(["git", "diff", "--name-only", commit, "--"],
                              capture_output=True, text=True, check=True)
    except (OSError, subprocess.CalledProcessError):
        return None
    return set(diff.stdout.split())


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("table", help="the mutant table")
    parser.add_argument("readme", help="the README that names the last full run")
    parser.add_argument("--out", required=True, help="file to write the picked ids to, one a line")
    args = parser.parse_args()

    rows = [line.split("\t") for line in pathlib.Path(args.table).read_text().splitlines()
            if line and not line.startswith("#")]
    readme = pathlib.Path(args.readme)
    match = PHRASE.search(readme.read_text()) if readme.exists() else None

    picked = [row[0] for row in rows]
    if match is None:
        reason = f"no commit of a full run in {args.readme}, so every row is run"
    else:
        commit = match.group(1)
        changed = changed_files(commit)
        if changed is None:
            reason = f"commit {commit} of the full run is not in this clone, so every row is run"
        elif args.table in changed:
            reason = f"the mutant table changed since commit {commit}, so every row is run"
        else:
            picked = [row[0] for row in rows if row[1] in changed]
            files = sorted({row[1] for row in rows if row[1] in changed})
            if files:
                reason = (f"the rows of {len(files)} file(s) changed since the full run on commit "
                          f"{commit}: " + ", ".join(files))
            else:
                reason = f"no file of the table changed since the full run on commit {commit}"

    pathlib.Path(args.out).write_text("".join(f"{mutant_id}\n" for mutant_id in picked))
    print(f"mutant rows: {len(picked)} of {len(rows)} picked, {reason}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
