#!/usr/bin/env python3
import collections
import os
import re
import sys

MACRO = re.compile(r"^fake(ram|regfile)")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


def fail(message):
    sys.exit(f"report: {message}")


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


# flow results in the order the stages write them
STAGES = [("synthesis", "1_2_yosys.v"), ("floorplan", "2_floorplan.odb"), ("placement", "3_place.odb"),
          ("clock tree", "4_cts.odb"), ("global routing", "5_1_grt.odb"), ("routing", "5_route.odb"),
          ("finish", "6_final.odb")]
CORNERS = ("WC", "BC")
SLACK = re.compile(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$")
SUMMARY_KEYS = {"design": str, "standard cells": int, "macros": int, "reset port loads": int, "routed": int}
EXCEPTION = re.compile(r"^\s*(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|"
                       r"set_disable_timing)\b", re.M)


def checked_path(path, corner):
    # worst path of a report_checks run for one corner, or None when the corner has no path
    text = read(path)
    if text.strip() in ("No paths found.", "no rst_n port"):
        return None
    corners = re.findall(r"^Corner: (\S+)$", text, re.M)
    if not corners or set(corners) != {corner}:
        fail(f"{path} does not report corner {corner}")
    for line in text.splitlines():
        match = SLACK.match(line)
        if match:
            start = re.search(r"^Startpoint: (\S+)", text, re.M)
            end = re.search(r"^Endpoint: (\S+)", text, re.M)
            if not start or not end:
                fail(f"no start or end point in {path}")
            return float(match.group(1)), start.group(1), end.group(1)
    fail(f"no slack parsed from {path}")


def signoff_summary(path):
    values = {}
    for line in read(path).splitlines():
        for key, kind in SUMMARY_KEYS.items():
            if line.startswith(key + " "):
                try:
                    values[key] = kind(line[len(key) + 1:])
                except ValueError:
                    fail(f"line not parsed in {path}: {line!r}")
                break
        else:
            fail(f"line not parsed in {path}: {line!r}")
    missing = set(SUMMARY_KEYS) - set(values)
    if missing:
        fail(f"{path} lacks {', '.join(sorted(missing))}")
    return values


def drc_count(path):
    text = read(path)
    count = len(re.findall(r"^\s*violation type:", text, re.M))
    if count == 0 and text.strip():
        fail(f"{path} holds text but no violation was parsed")
    return count


PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;")
DELAY = re.compile(r"^set_(input|output)_delay\s+(-?[\d.]+)\s+(.*)$")
CLOCK = re.compile(r"^create_clock\s+-name\s+(\S+)\s+-period\s+([\d.]+)\s+\[get_ports \{(\S+)\}\]")


def top_ports(path, top):
    # port bits of the top module of a netlist written by openroad
    ports = {}
    inside = False
    for line in read(path).splitlines():
        if line.startswith("module "):
            inside = line.split()[1].split("(")[0].lstrip("\\") == top
        elif line.startswith("endmodule"):
            inside = False
        elif inside:
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                name = name.lstrip("\\")
                if msb is None:
                    ports[name] = direction
                else:
                    for index in range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1):
                        ports[f"{name}[{index}]"] = direction
    if not ports:
        fail(f"no port of {top} parsed from {path}")
    return ports


def port_constraints(sdc_path, netlist_path, top):
    # the stated clock on clk, and a minimum and a maximum delay on every other port
    period = re.search(r"^set clk_period (\S+)$", read(os.path.join(os.path.dirname(__file__), "wrc_top.sdc")),
                       re.M)
    if not period:
        fail("no clock period in the sdc of make synth")
    notes = []
    text = read(sdc_path)
    clocks = [CLOCK.match(line).groups() for line in text.splitlines() if line.startswith("create_clock")
              and CLOCK.match(line)]
    if len([line for line in text.splitlines() if line.startswith("create_clock")]) != len(clocks):
        fail(f"create_clock not parsed in {sdc_path}")
    if [(port, float(value)) for _, value, port in clocks] != [("clk", float(period.group(1)))]:
        notes.append(f"clocks {clocks} are not clk at {period.group(1)} ps")
    found = collections.defaultdict(set)
    for line in text.splitlines():
        if line.startswith(("set_input_delay", "set_output_delay")):
            match = DELAY.match(line)
            ports = re.search(r"\[get_ports \{([^}]*)\}\]\s*$", line)
            kinds = [kind for kind in ("-min", "-max") if re.search(rf"\s{kind}(\s|$)", line)]
            if not match or not ports or "-clock [get_clocks {clk}]" not in line:
                fail(f"port delay not parsed in {sdc_path}: {line!r}")
            for port in ports.group(1).split():
                found[(match.group(1), port)].update(kinds or ["-min", "-max"])
    missing = []
    for port, direction in top_ports(netlist_path, top).items():
        if port == "clk":
            continue
        if direction == "inout" or found.get((direction, port)) != {"-min", "-max"}:
            missing.append(port)
    if missing:
        notes.append(f"{len(missing)} ports lack a minimum or maximum delay, first {missing[0]}")
    return notes


def layout_run(work, argument):
    run, _, rest = argument.partition(":")
    top, _, parameters = rest.partition(":")
    top = top or run
    pairs = parameters.split(",") if parameters else []
    if len(pairs) % 2:
        fail(f"parameters of {run} are not name and value pairs: {parameters}")
    size = " ".join(f"{name}={value}" for name, value in zip(pairs[::2], pairs[1::2])) or "whole"
    row = {"run": run, "top": top, "size": size, "notes": []}
    base = os.path.join(work, run)
    if not os.path.isdir(base):
        row["status"] = "not run"
        return row
    results = os.path.join(base, "results/asap7", run, "base")
    reports = os.path.join(base, "reports/asap7", run, "base")
    logs = os.path.join(base, "logs/asap7", run, "base")
    reached = [name for name, result in STAGES if os.path.isfile(os.path.join(results, result))]
    if reached:
        modules = parse_netlist(os.path.join(results, "1_2_yosys.v"))
        cells, macros = totals(modules, top, {})
        row["synth cells"] = cells
        row["synth macros"] = sum(macros.values())
    if len(reached) < len(STAGES):
        running = os.path.isdir(logs) and any(name.endswith(".tmp.log") for name in os.listdir(logs))
        after = reached[-1] if reached else "nothing"
        row["status"] = ("running" if running else "stopped") + f", {after} done"
        return row

    summary = signoff_summary(os.path.join(reports, "signoff_summary.txt"))
    if summary["design"] != top:
        fail(f"the sign-off of {run} read {summary['design']}, not {top}")
    row.update(cells=summary["standard cells"], macros=summary["macros"], routed=summary["routed"] == 1,
               reset_loads=summary["reset port loads"])
    row["drc"] = drc_count(os.path.join(reports, "5_route_drc.rpt"))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            found = checked_path(os.path.join(reports, f"signoff_{corner}_{check}.txt"), corner)
            if found is None:
                fail(f"no {check} path at {corner} in {run}")
            row[(corner, check)] = found
            row[(corner, "reset " + check)] = checked_path(
                os.path.join(reports, f"signoff_{corner}_reset_{check}.txt"), corner)
    unchecked = read(os.path.join(reports, "signoff_check_setup.txt")).strip()
    if unchecked:
        row["notes"].append("check_setup: " + " / ".join(unchecked.splitlines()[:3]))
    row["notes"].extend(port_constraints(os.path.join(results, "6_final.sdc"),
                                         os.path.join(results, "6_final.v"), top))
    exceptions = EXCEPTION.findall(read(os.path.join(results, "6_final.sdc")))
    if exceptions:
        row["notes"].append("final sdc holds " + ", ".join(sorted(set(exceptions))))
    slacks = [row[(corner, check)][0] for corner in CORNERS for check in ("setup", "hold")]
    passed = row["routed"] and row["drc"] == 0 and min(slacks) >= 0 and not row["notes"]
    row["status"] = "pass" if passed else "fail"
    return row


def layout(work, arguments):
    rows = [layout_run(work, argument) for argument in arguments]

    def slack(row, key):
        found = row.get(key)
        return "none" if found is None else f"{found[0]:.1f}"

    print(f"{'run':<24} {'size':<12} {'cells':>7} {'final':>7} {'macros':>6} {'WC setup':>9} {'WC hold':>8} "
          f"{'BC setup':>9} {'BC hold':>8} {'reset WC':>9} {'reset BC':>9} {'routed':>6} {'drc':>5}  result")
    for row in rows:
        cells = row.get("synth cells", "")
        if "cells" not in row:
            print(f"{row['run']:<24} {row['size']:<12} {cells:>7}  {row['status']}")
            continue
        print(f"{row['run']:<24} {row['size']:<12} {cells:>7} {row['cells']:>7} {row['macros']:>6} "
              f"{slack(row, ('WC', 'setup')):>9} {slack(row, ('WC', 'hold')):>8} "
              f"{slack(row, ('BC', 'setup')):>9} {slack(row, ('BC', 'hold')):>8} "
              f"{slack(row, ('WC', 'reset setup')):>9} {slack(row, ('BC', 'reset hold')):>9} "
              f"{'yes' if row['routed'] else 'no':>6} {row['drc']:>5}  {row['status']}")
    print()
    print("reset columns: worst setup slack from rst_n at WC and worst hold slack from it at BC")
    print()
    print("worst path of each finished run and corner")
    print(f"{'slack':>8}  {'run':<24} {'check':<9} startpoint -> endpoint")
    for row in rows:
        if "cells" not in row:
            continue
        for corner in CORNERS:
            for check in ("setup", "hold"):
                value, start, end = row[(corner, check)]
                print(f"{value:>8.1f}  {row['run']:<24} {corner + ' ' + check:<9} {start} -> {end}")
        for note in row["notes"]:
            print(f"          {row['run']}: {note}")
    return all(row["status"] == "pass" for row in rows)



def no_logic(path, top):
    # a parent whose run would lay out nothing: no cell and no macro once its units are cut out
    cells, macros = totals(parse_netlist(path), top, {})
    print(f"{top}: {cells} standard cells, {sum(macros.values())} macros of its own")
    return cells == 0 and not macros


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--no-logic":
        if len(sys.argv) != 4:
            fail("--no-logic takes a netlist and a top module")
        if not no_logic(sys.argv[2], sys.argv[3]):
            sys.exit(f"report: {sys.argv[3]} holds logic of its own and needs a layout run")
        return
    if len(sys.argv) > 1 and sys.argv[1] == "--layout":
        if len(sys.argv) < 4:
            fail("no layout run named")
        if not layout(sys.argv[2], sys.argv[3:]):
            sys.exit("report: not every layout run passed")
        return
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
    else:
        sys.exit("report: a synthesized unit has a failing path")


if __name__ == "__main__":
    main()
