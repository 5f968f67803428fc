#!/usr/bin/env python3
import collections
import os
import re
import sys

MACRO = re.compile(r"^fake(ram|regfile)")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


def fail(message):
    sys.exit(f"synth report: {message}")


def read(path):
    if not os.path.isfile(path):
        fail(f"{path} is missing")
    with open(path) as handle:
        return handle.read()


def parse_netlist(path):
    modules = collections.OrderedDict()
    current = None
    for line in read(path).splitlines():
        if line.startswith("module "):
            current = modules.setdefault(line.split()[1].split("(")[0], [])
        elif line.startswith("endmodule"):
            current = None
        elif current is not None:
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                current.append((match.group(1).lstrip("\\"), match.group(2).lstrip("\\")))
    if not modules:
        fail(f"no module in {path}")
    return modules


def totals(modules, name, memo):
    if name in memo:
        return memo[name]
    cells = 0
    macros = collections.Counter()
    for kind, _ in modules.get(name, []):
        if kind in modules:
            sub_cells, sub_macros = totals(modules, kind, memo)
            cells += sub_cells
            macros.update(sub_macros)
        elif MACRO.match(kind):
            macros[kind] += 1
        else:
            cells += 1
    memo[name] = (cells, macros)
    return memo[name]


def tree(modules, name, prefix, depth, memo, rows):
    for kind, instance in modules.get(name, []):
        if kind not in modules:
            continue
        cells, macros = totals(modules, kind, memo)
        rows.append((depth, prefix + instance, kind, cells, sum(macros.values())))
        if depth < 3:
            tree(modules, kind, prefix + instance + "/", depth + 1, memo, rows)


def parse_paths(path):
    paths = []
    start = end = None
    for line in read(path).splitlines():
        if line.startswith("Startpoint:"):
            start = line.split()[1]
        elif line.startswith("Endpoint:"):
            end = line.split()[1]
        elif line.rstrip().endswith(("slack (VIOLATED)", "slack (MET)")):
            paths.append((float(line.split()[0]), start, end))
    if not paths:
        fail(f"no path parsed from {path}")
    return paths


def main():
    work = sys.argv[1]
    results = os.path.join(work, "results/asap7/wrc_top/base")
    reports = os.path.join(work, "reports/asap7/wrc_top/base")
    modules = parse_netlist(os.path.join(results, "1_2_yosys.v"))
    if "wrc_top" not in modules:
        fail("wrc_top is not in the netlist")
    memo = {}
    cells, macros = totals(modules, "wrc_top", memo)
    if cells == 0:
        fail("the netlist has no standard cell")

    print(f"standard cells: {cells}")
    print("macros: " + ", ".join(f"{count} {kind}" for kind, count in sorted(macros.items())))
    print()
    print(f"{'instance':<48} {'module':<36} {'cells':>9} {'macros':>6}")
    rows = []
    tree(modules, "wrc_top", "", 0, memo, rows)
    for depth, instance, kind, count, macro_count in rows:
        kind = kind if len(kind) <= 36 else kind[:33] + "..."
        print(f"{'  ' * depth + instance:<48} {kind:<36} {count:>9} {macro_count:>6}")

    summary = read(os.path.join(reports, "sta_summary.txt"))
    figures = re.findall(r"^(worst slack|tns) (max|min) (-?[\d.]+)", summary, re.M)
    if len(figures) != 3:
        fail(f"sta summary not parsed: {summary!r}")
    print()
    for name, kind, value in figures:
        print(f"{name} {'setup' if kind == 'max' else 'hold'}: {value} ps")
    endpoints = read(os.path.join(reports, "sta_setup_endpoints.txt"))
    print(f"failing setup endpoints: {endpoints.count('(VIOLATED)')}")

    print()
    print(f"{'slack':>8}  startpoint -> endpoint")
    for slack, start, end in parse_paths(os.path.join(reports, "sta_setup_paths.txt")):
        print(f"{slack:>8.1f}  {start} -> {end}")


if __name__ == "__main__":
    main()
