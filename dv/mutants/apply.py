#!/usr/bin/env python3
"""Copy the source tree and plant one mutant from the table in the copy."""
import pathlib
import shutil
import sys


def main() -> int:
    table, mutant_id, copy_root = sys.argv[1], sys.argv[2], pathlib.Path(sys.argv[3])
    rows = [line.split("\t") for line in pathlib.Path(table).read_text().splitlines()
            if line and not line.startswith("#")]
    row = next((r for r in rows if r[0] == mutant_id), None)
    if row is None:
        print(f"{mutant_id}: not in {table}")
        return 2
    _, path, number, _, old, new, _ = row
    if copy_root.exists():
        shutil.rmtree(copy_root)
    for folder in ("rtl", "dv", "sw", "tools"):
        shutil.copytree(folder, copy_root / folder)
    shutil.copy("Makefile", copy_root / "Makefile")

    target = copy_root / path
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    code = lines[index].split("//")[0].strip()
    if code != old:
        print(f"{mutant_id}: line {path}:{number} no longer reads '{old}'")
        (copy_root.parent / "stale").touch()
        return 0
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
