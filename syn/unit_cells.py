#!/usr/bin/env python3
"""Registers and cells per unit of a flat synthesized netlist.

A register belongs to the unit named by the leading instance names of its own
name. Every other cell is given to the unit of the nearest register (or output
port) that it drives, found by a walk back from every register input at once.
"""
import argparse
import collections
import re
import sys

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "rd_out", "rdata_out"}
CELL_RE = re.compile(r"^\s*(\S+)\s+(\\\S+|\S+)\s+\($")
PIN_RE = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
ASSIGN_RE = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?);$")


def unit_of(name, depth):
    name = name.lstrip("\\")
    parts = name.split(".")[:-1]
    parts = [p for p in parts if p.startswith("u_")]  # generate blocks are left out
    return ".".join(parts[:depth]) if parts else "(top)"


def nets(expr):
    return re.findall(r"\\\S+|[A-Za-z_][\w$]*(?:\[\d+\])?", expr)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--depth", type=int, default=2)
    parser.add_argument("--prefix", default="", help="only units starting with this")
    args = parser.parse_args()

    cells = {}  # name -> (type, inputs, outputs)
    alias = collections.defaultdict(list)  # driven net -> driving nets
    current = None
    with open(args.netlist) as handle:
        for line in handle:
            if current is None:
                match = CELL_RE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire"):
                    current = (match.group(1), match.group(2), [], [])
                    continue
                match = ASSIGN_RE.match(line)
                if match:
                    for net in nets(match.group(1)):
                        alias[net].extend(nets(match.group(2)))
                continue
            if line.strip().startswith(");"):
                cells[current[1]] = (current[0], current[2], current[3])
                current = None
                continue
            match = PIN_RE.match(line)
            if match:
                pin, net = match.group(1), match.group(2).strip()
                (current[3] if pin in OUTPUT_PINS else current[2]).append(net)
    if not cells:
        sys.exit("no cells found in " + args.netlist)

    driver = {}
    for name, (_, _, outputs) in cells.items():
        for net in outputs:
            driver[net] = name

    def is_register(kind):
        return kind.startswith("DFF") or kind.startswith("DHL") or kind.startswith("DLL")

    owner = {}
    queue = collections.deque()
    for name, (kind, _, _) in cells.items():
        if is_register(kind) or kind.startswith("fake"):
            owner[name] = unit_of(name, args.depth)
            queue.append(name)
    while queue:
        name = queue.popleft()
        stack = list(cells[name][1])
        while stack:
            net = stack.pop()
            if net in alias:
                stack.extend(alias.pop(net))
                continue
            source = driver.get(net)
            if source is not None and source not in owner:
                owner[source] = owner[name]
                queue.append(source)

    registers = collections.Counter()
    total = collections.Counter()
    for name, (kind, _, _) in cells.items():
        unit = owner.get(name, "(ports)")
        total[unit] += 1
        if is_register(kind):
            registers[unit] += 1
    print(f"{'unit':40s} {'registers':>10s} {'cells':>10s}")
    for unit in sorted(total):
        if unit.startswith(args.prefix):
            print(f"{unit:40s} {registers[unit]:10d} {total[unit]:10d}")
    print(f"{'total':40s} {sum(registers.values()):10d} {sum(total.values()):10d}")


if __name__ == "__main__":
    main()
