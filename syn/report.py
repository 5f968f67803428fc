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
            current = modules.setdefault(line.split()[1].split("(")[0].lstrip("\\"), [])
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


PIN = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+ [\^v] (\S+) \((\S+)\)$")


def parse_paths(path):
    # logic levels are the cells between the launching and the capturing instance
    paths = []
    start = end = None
    cells = []
    for line in read(path).splitlines():
        if line.startswith("Startpoint:"):
            start = line.split()[1]
            cells = []
        elif line.startswith("Endpoint:"):
            end = line.split()[1]
        elif line.rstrip().endswith(("slack (VIOLATED)", "slack (MET)")):
            instances = []
            for name in cells:
                if not instances or instances[-1] != name:
                    instances.append(name)
            levels = max(len(instances) - 2, 0)
            paths.append((float(line.split()[0]), start, end, levels))
        else:
            match = PIN.match(line)
            if match and match.group(2) not in ("in", "out"):
                cells.append(match.group(1).rsplit("/", 1)[0])
            elif match:
                cells.append(match.group(1))
    if not paths:
        fail(f"no path parsed from {path}")
    return paths


def internal_slack(path):
    for line in read(path).splitlines():
        if line.rstrip().endswith(("slack (VIOLATED)", "slack (MET)")):
            return float(line.split()[0])
    if "No paths found" in read(path):
        return None
    fail(f"no slack parsed from {path}")


def main():
    work, units = sys.argv[1], sys.argv[2:]
    if not units:
        fail("no unit named")
    summary = []
    trees = []
    worst = []
    first = []
    macro_lines = []
    for argument in units:
        # a run may link the netlists of other runs for its black boxes
        unit, _, links = argument.partition(":")
        results = os.path.join(work, unit, "results/asap7", unit, "base")
        reports = os.path.join(work, unit, "reports/asap7", unit, "base")
        modules = parse_netlist(os.path.join(results, "1_2_yosys.v"))
        used = {kind for cells_of in modules.values() for kind, _ in cells_of}
        roots = [name for name in modules if name not in used]
        if len(roots) != 1:
            fail(f"the netlist of {unit} has {len(roots)} top modules")
        top = roots[0]
        for link in filter(None, links.split(",")):
            linked = parse_netlist(os.path.join(work, link, "results/asap7", link, "base", "1_2_yosys.v"))
            for name, cells_of in linked.items():
                if modules.get(name) and modules[name] != cells_of:
                    fail(f"module {name} differs between the netlists of {unit} and {link}")
                modules[name] = cells_of
        memo = {}
        cells, macros = totals(modules, top, memo)
        if cells == 0:
            fail(f"the netlist of {unit} has no standard cell")
        macro_lines.append((unit, macros))
        rows = []
        tree(modules, top, "", 0, memo, rows)
        trees.append((unit, rows))

        text = read(os.path.join(reports, "sta_summary.txt"))
        figures = dict(((name, kind), float(value)) for name, kind, value in
                       re.findall(r"^(worst slack|tns) (max|min) (-?[\d.]+)", text, re.M))
        if len(figures) != 3:
            fail(f"sta summary of {unit} not parsed: {text!r}")
        failing = read(os.path.join(reports, "sta_setup_endpoints.txt")).count("(VIOLATED)")
        internal = internal_slack(os.path.join(reports, "sta_internal_path.txt"))
        summary.append((unit, cells, sum(macros.values()), figures[("worst slack", "max")],
                        internal, failing, figures[("tns", "max")], figures[("worst slack", "min")]))
        paths = parse_paths(os.path.join(reports, "sta_setup_paths.txt"))
        first.append((unit,) + min(paths))
        for slack, start, end, levels in paths:
            if slack < 0:
                worst.append((slack, unit, start, end, levels))

    print(f"{'unit':<20} {'cells':>9} {'macros':>6} {'setup wns':>10} {'reg-reg':>8} "
          f"{'failing':>7} {'tns':>10} {'hold wns':>9}")
    for unit, cells, macro_count, wns, internal, failing, tns, hold in summary:
        internal_text = "none" if internal is None else f"{internal:.1f}"
        print(f"{unit:<20} {cells:>9} {macro_count:>6} {wns:>10.1f} {internal_text:>8} "
              f"{failing:>7} {tns:>10.1f} {hold:>9.1f}")
    print()
    for unit, macros in macro_lines:
        print(f"macros of {unit}: " + (", ".join(f"{count} {kind}" for kind, count in sorted(macros.items()))
                                       or "none"))
    for unit, rows in trees:
        if not rows:
            continue
        print()
        print(f"{unit}: {'instance':<44} {'module':<36} {'cells':>9} {'macros':>6}")
        for depth, instance, kind, count, macro_count in rows:
            print(f"  {'  ' * depth + instance:<50} {kind.split('$')[0]:<36} {count:>9} {macro_count:>6}")
    print()
    print("worst path of each unit")
    print(f"{'slack':>8} {'levels':>6}  {'unit':<20} startpoint -> endpoint")
    for unit, slack, start, end, levels in first:
        print(f"{slack:>8.1f} {levels:>6}  {unit:<20} {start} -> {end}")
    print()
    print("failing paths, worst endpoint first")
    print(f"{'slack':>8} {'levels':>6}  {'unit':<20} startpoint -> endpoint")
    for slack, unit, start, end, levels in sorted(worst)[:40]:
        print(f"{slack:>8.1f} {levels:>6}  {unit:<20} {start} -> {end}")
    if not worst:
        print("no failing path")


if __name__ == "__main__":
    main()
