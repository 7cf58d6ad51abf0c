#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL, measured in Verilator."""
import argparse
import concurrent.futures
import fnmatch
import os
import pathlib
import re
import subprocess
import sys
import time

# BUILDS
MACROS = ["-f", "rtl/sim_macros.f"]
NODE = MACROS + ["-f", "rtl/bnt_node.f", "-f", "dv/tb/tb.f", "dv/model/bnt_model.c"]
TOPS = {
    "tb_dup": MACROS + ["-f", "rtl/dup.f", "-f", "dv/dup/tb.f"],
    "tb_bqm": MACROS + ["-f", "rtl/bqm.f", "-f", "dv/bqm/tb.f"],
    "tb_tc": MACROS + ["-f", "dv/tc/tb.f"],
    "tb_tx_path": MACROS + ["-f", "dv/tx/tb.f"],
    "tb_sup": MACROS + ["-f", "dv/sup/tb_sup.f"],
    "tb_node_table": MACROS + ["-f", "dv/sup/tb_node_table.f"],
    "tb_regs": MACROS + ["-f", "dv/regs/tb.f"],
    "tb_servo": MACROS + ["-f", "dv/servo/tb.f"],
    "tb_node": NODE,
    "tb_ring": NODE,
    "tb_quad": NODE,
    "tb_clock_lan": NODE,
}
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--timescale", "1ps/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2",
]
# A random start builds the top again with --x-initial unique and runs it with
# +verilator+rand+reset+2, which gives every variable that has no initializer a
# value drawn from +verilator+seed at time zero. The testbench variables are
# drawn too, so only testbenches that set every variable before use are run so.
RANDOM_FLAGS = ["--x-initial", "unique"]
RANDOM_SUFFIX = "_rand"
RUN_LIMIT_S = 1200


def run_logged(command, log, cwd=None, timeout=None):
    with open(log, "w") as out:
        try:
            return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ntime-out after {timeout} s\n")
            return "timeout"


def build(target, out, jobs):
    root = pathlib.Path.cwd()
    top = target.removesuffix(RANDOM_SUFFIX)
    extra = RANDOM_FLAGS if target.endswith(RANDOM_SUFFIX) else []
    obj = out / "obj" / target
    obj.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, *extra, "--top-module", top, "--Mdir", str(obj),
               "-j", str(jobs), "-CFLAGS", f"-I{root}/sw -I{root}/dv/model", *TOPS[top]]
    start = time.time()
    status = run_logged(command, out / f"build_{target}.log")
    return target, status, time.time() - start


def simulate(test, out):
    name, target, seed, plusargs = test
    run_dir = out / "run" / name
    run_dir.mkdir(parents=True, exist_ok=True)
    data = run_dir / "coverage.dat"
    if data.exists():
        data.unlink()
    top = target.removesuffix(RANDOM_SUFFIX)
    binary = (out / "obj" / target / f"V{top}").resolve()
    random = ["+verilator+rand+reset+2"] if target.endswith(RANDOM_SUFFIX) else []
    command = [str(binary), f"+verilator+seed+{seed}", *random,
               f"+verilator+coverage+file+{data.resolve()}", f"+out_dir={run_dir.resolve()}",
               *plusargs]
    start = time.time()
    status = run_logged(command, run_dir / "sim.log", cwd=run_dir, timeout=RUN_LIMIT_S)
    log = (run_dir / "sim.log").read_text(errors="replace")
    ok = status == 0 and "%Error" not in log and data.exists()
    return name, ok, status, time.time() - start


# SCHEDULE
def build_jobs(target, jobs):
    """Jobs a build takes. A build of the whole node takes them all, because its runs wait on
    it and Verilator groups its output into as many files as it is given jobs."""
    return jobs if TOPS[target.removesuffix(RANDOM_SUFFIX)] is NODE else 1


def build_and_run(tests, out, jobs):
    """Builds the tops and runs the tests, keeping to jobs processes at a time.

    The node builds start first, and every other build just ahead of the first test that needs
    it. Items start strictly in this order whenever enough jobs are free, except that a test
    whose top is not built yet lets the items behind it go first."""
    waiting = [("build", target) for target in dict.fromkeys(test[1] for test in tests)
               if TOPS[target.removesuffix(RANDOM_SUFFIX)] is NODE]
    for test in tests:
        if ("build", test[1]) not in waiting:
            waiting.append(("build", test[1]))
        waiting.append(("run", test))
    built = {}
    failed = []
    free = jobs
    running = {}
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        while waiting or running:
            for item in list(waiting):
                kind, what = item
                if kind == "run" and what[1] not in built:
                    continue
                cost = build_jobs(what, jobs) if kind == "build" else 1
                if cost > free:
                    break
                waiting.remove(item)
                if kind == "run" and not built[what[1]]:
                    failed.append(f"run {what[0]} (not built)")
                    continue
                free -= cost
                if kind == "build":
                    future = pool.submit(build, what, out, cost)
                else:
                    future = pool.submit(simulate, what, out)
                running[future] = (kind, cost)
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, cost = running.pop(future)
                free += cost
                if kind == "build":
                    target, status, seconds = future.result()
                    built[target] = status == 0
                    print(f"build {target}: {'ok' if status == 0 else 'FAILED'} {seconds:.0f} s",
                          flush=True)
                    if status != 0:
                        failed.append(f"build {target}")
                else:
                    name, ok, status, seconds = future.result()
                    print(f"{'PASS' if ok else 'FAIL'} {name} {seconds:.0f} s", flush=True)
                    if not ok:
                        failed.append(f"run {name} (exit {status})")
    return failed


# TEST SELECTION
def read_tests(test_list, chosen_list):
    listed = {}
    for line in test_list.read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            listed[words[0]] = words
    tests = []
    for line in chosen_list.read_text().splitlines():
        name = line.split("#", 1)[0].strip()
        if not name:
            continue
        if name not in listed:
            sys.exit(f"coverage: {name} is not in {test_list}")
        words = listed[name]
        if words[3] != "pass":
            sys.exit(f"coverage: {name} is listed {words[3]}, only passing tests are run")
        if words[1] not in TOPS:
            sys.exit(f"coverage: no Verilator build for top {words[1]}")
        target = words[1] + (RANDOM_SUFFIX if "+RANDOM_STATE" in words[4:] else "")
        tests.append((name, target, words[2], words[4:]))
    return tests


# COVERAGE DATA
def read_points(path):
    """Line and branch points keyed by source, cover points keyed by name.

    A cover property is named by its module and label, a covergroup bin by its
    group, point and bin, so the instances of one checker in a ring or in
    several testbenches fall together."""
    points = {}
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C "):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"coverage: unparsed line in {path}: {line[:80]}")
        try:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            kind = fields["page"].split("/")[0]
            count = int(match.group(2))
            if kind == "v_user":
                module = fields["page"].split("/", 1)[1]
                key = (kind, fields["f"], 0, "", f"{module}.{fields['o']}", "property")
                lines = {int(fields["l"])}
            elif kind == "v_covergroup":
                key = (kind, fields["f"], 0, "", fields["h"],
                       "cross" if fields.get("cross") == "1" else "bin")
                lines = {int(fields["l"])}
            else:
                key = (kind, fields["f"], int(fields["l"]), fields.get("n", ""),
                       fields.get("o", ""), "")
                lines = set()
                for part in fields.get("S", fields["l"]).split(","):
                    low, _, high = part.partition("-")
                    lines.update(range(int(low), int(high or low) + 1))
        except (KeyError, ValueError, IndexError):
            sys.exit(f"coverage: unparsed line in {path}: {line[:80]}")
        if key in points:
            old_lines, old_count = points[key]
            if kind in ("v_user", "v_covergroup"):
                points[key] = (old_lines | lines, old_count + count)
            else:
                points[key] = (old_lines | lines, max(old_count, count))
        else:
            points[key] = (lines, count)
    return points


def simulation_only_lines(path):
    """Lines inside `ifndef SYNTHESIS (or the `else of `ifdef SYNTHESIS)."""
    stack = []
    lines = set()
    for number, text in enumerate(path.read_text().splitlines(), 1):
        word = text.strip().split()
        directive = word[0] if word else ""
        if directive in ("`ifdef", "`ifndef"):
            stack.append([word[1], directive == "`ifndef"])
        elif directive == "`elsif":
            stack[-1] = [word[1], False]
        elif directive == "`else":
            stack[-1][1] = not stack[-1][1]
        elif directive == "`endif":
            stack.pop()
        elif any(macro == "SYNTHESIS" and undefined for macro, undefined in stack):
            lines.add(number)
    return lines


def read_exclusions(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"coverage: {path}:{number} needs a file, a match and a reason")
        pattern, match, reason = fields
        if match not in ("ifndef SYNTHESIS", "not instantiated") and not match.startswith(
                ("line ", "function ", "bin ")):
            sys.exit(f"coverage: {path}:{number} has an unknown match {match!r}")
        rows.append({"row": number, "file": pattern, "match": match, "reason": reason,
                     "hits": 0})
    return rows


def read_open(path):
    """Known gaps: cover points and file figures that a run could reach but none does yet."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"coverage: {path}:{number} needs a file, a match and a reason")
        pattern, match, reason = fields
        if match not in ("lines", "branches") and not match.startswith("bin "):
            sys.exit(f"coverage: {path}:{number} has an unknown match {match!r}")
        rows.append({"row": number, "file": pattern, "match": match, "reason": reason,
                     "hits": 0})
    return rows


def excluded_lines(rows, file_name, cache):
    """Line numbers of file_name excluded by each row."""
    if file_name not in cache:
        source = pathlib.Path(file_name)
        text = source.read_text().splitlines()
        result = []
        for row in rows:
            if not fnmatch.fnmatch(file_name, row["file"]):
                continue
            if row["match"].startswith("bin "):
                continue
            if row["match"] == "ifndef SYNTHESIS":
                result.append((row, simulation_only_lines(source)))
            elif row["match"] == "not instantiated":
                continue
            elif row["match"].startswith("function "):
                name = row["match"][len("function "):]
                inside = set()
                start = None
                for n, t in enumerate(text, 1):
                    if start is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", t):
                        start = n
                    if start is not None:
                        inside.add(n)
                        if re.search(r"\bendfunction\b", t):
                            break
                result.append((row, inside))
            else:
                regex = re.compile(row["match"][len("line "):])
                result.append((row, {n for n, t in enumerate(text, 1) if regex.search(t)}))
        cache[file_name] = result
    return cache[file_name]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def excluded_bin(rows, file_name, name):
    for row in rows:
        if (row["match"].startswith("bin ") and fnmatch.fnmatch(file_name, row["file"])
                and fnmatch.fnmatch(name, row["match"][len("bin "):])):
            row["hits"] += 1
            return row
    return None


def open_row(gaps, file_name, match):
    for row in gaps:
        if fnmatch.fnmatch(file_name, row["file"]) and (
                row["match"] == match or (row["match"].startswith("bin ") and fnmatch.fnmatch(
                    match, row["match"][len("bin "):]))):
            row["hits"] += 1
            return row
    return None


def report(points, rows, gaps, minimum, out):
    files = {}
    bins = []
    cache = {}
    for (kind, file_name, line, _, name, form), (lines, count) in points.items():
        if kind in ("v_user", "v_covergroup"):
            bins.append((file_name, name, form, count))
            continue
        if not file_name.startswith("rtl/") or kind not in ("v_line", "v_branch"):
            continue
        skip = False
        for row, excluded in excluded_lines(rows, file_name, cache):
            if line in excluded:
                row["hits"] += 1
                skip = True
        if skip:
            continue
        entry = files.setdefault(file_name, {"lines": {}, "branches": [0, 0]})
        if kind == "v_line":
            for number in lines:
                if any(number in excluded for _, excluded in excluded_lines(rows, file_name, cache)):
                    continue
                entry["lines"][number] = entry["lines"].get(number, True) and count > 0
        else:
            entry["branches"][0] += count > 0
            entry["branches"][1] += 1

    problems = []
    known = []
    listed = sorted(str(p) for p in pathlib.Path("rtl").rglob("*.sv"))
    text = [f"{'file':44} {'lines':>15} {'branches':>15}"]
    total = [0, 0, 0, 0]
    for file_name in listed:
        entry = files.get(file_name)
        if entry is None:
            text.append(f"{file_name:44} {'no points':>15}")
            source = pathlib.Path(file_name).read_text()
            unused = [row for row in rows if row["match"] == "not instantiated"
                      and fnmatch.fnmatch(file_name, row["file"])]
            for row in unused:
                row["hits"] += 1
            if re.search(r"^\s*always", source, re.M) and not unused:
                problems.append(f"{file_name} holds logic but no coverage point")
            continue
        line_hit = sum(entry["lines"].values())
        line_all = len(entry["lines"])
        branch_hit, branch_all = entry["branches"]
        total = [total[0] + line_hit, total[1] + line_all, total[2] + branch_hit,
                 total[3] + branch_all]
        line_pct = percent(line_hit, line_all)
        branch_pct = percent(branch_hit, branch_all)
        low = [what for what, pct in (("lines", line_pct), ("branches", branch_pct))
               if pct < minimum]
        text.append(f"{file_name:44} {line_hit:5}/{line_all:<5} {line_pct:5.1f}%"
                    f" {branch_hit:5}/{branch_all:<5} {branch_pct:5.1f}%"
                    + ("  BELOW " + " ".join(low) if low else ""))
        for what in low:
            if open_row(gaps, file_name, what):
                known.append(f"{file_name} {what} under {minimum:.0f}%")
            else:
                problems.append(f"{file_name} {what} under {minimum:.0f}%")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    text.append(f"{'total':44} {total[0]:5}/{total[1]:<5} {line_pct:5.1f}%"
                f" {total[2]:5}/{total[3]:<5} {branch_pct:5.1f}%")
    text.append(f"each file must reach {minimum:.0f}% of its lines and of its branches")

    text.append("")
    text.append("cover points (cover properties and covergroup bins):")
    hit = 0
    for file_name, name, form, count in sorted(bins):
        row = None if count else excluded_bin(rows, file_name, name)
        gap = None if count or row else open_row(gaps, file_name, name)
        state = "hit " if count else ("excl" if row else ("open" if gap else "MISS"))
        text.append(f"  {state} {count:8} {form:8} {name}  ({file_name})")
        hit += count > 0
        if gap:
            known.append(f"cover point {name} is not hit")
        elif not count and not row:
            problems.append(f"cover point {name} is not hit")
    text.append(f"  {hit} of {len(bins)} hit")
    if not bins:
        text.append("  none in the build")
        problems.append("no cover point in the build")

    text.append("")
    for row in rows:
        text.append(f"exclusion row {row['row']}: {row['hits']} points ({row['file']}, {row['match']})")
        if row["hits"] == 0:
            problems.append(f"exclusion row {row['row']} matches no coverage point")
    for row in gaps:
        text.append(f"open row {row['row']}: {row['hits']} points ({row['file']}, {row['match']})")
        if row["hits"] == 0:
            problems.append(f"open row {row['row']} matches no missed point")
    text.append("")
    text.append(f"known gaps, listed in the open file with their reasons: {len(known)}")
    text += [f"  {item}" for item in known]
    (out / "report.txt").write_text("\n".join(text + [""] + [f"coverage: {item}"
                                                            for item in problems]) + "\n")
    print("\n".join(text))
    for item in problems:
        print(f"coverage: {item}")
    return not problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--tests", default="dv/tests/tests.list")
    parser.add_argument("--chosen", default="dv/coverage/runs.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    parser.add_argument("--open", default="dv/coverage/open.tsv")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true")
    args = parser.parse_args()

    out = pathlib.Path(args.build) / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    tests = read_tests(pathlib.Path(args.tests), pathlib.Path(args.chosen))
    rows = read_exclusions(pathlib.Path(args.exclusions))
    gaps = read_open(pathlib.Path(args.open))
    failed = []
    start = time.time()

    if not args.report_only:
        failed += build_and_run(tests, out, args.jobs)

    data = [out / "run" / test[0] / "coverage.dat" for test in tests]
    missing = [str(path) for path in data if not path.exists()]
    if missing:
        failed.append("no coverage data: " + " ".join(missing))
    data = [str(path) for path in data if path.exists()]
    if not data:
        print("coverage: no coverage data")
        return 1
    merged = out / "merged.dat"
    status = subprocess.run(["verilator_coverage", "--write", str(merged), *data]).returncode
    if status != 0:
        print("coverage: verilator_coverage failed to merge")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotate"),
                    "--annotate-min", "1", str(merged)], stdout=subprocess.DEVNULL)

    met = report(read_points(merged), rows, gaps, args.minimum, out)
    print(f"coverage: {len(data)} runs merged, {time.time() - start:.0f} s")
    for item in failed:
        print(f"coverage: FAILED {item}")
    return 0 if met and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
