#!/usr/bin/env python3
"""Line, branch and cover-point report from a merged Verilator coverage file."""

import argparse
import fnmatch
import glob
import os
import re
import sys

LINE_FORMAT = re.compile(r"^C '(.*)' (\d+)$")
KINDS = ("line", "branch", "function", "cover")


def parse_data(path, problems):
    points = []
    try:
        handle = open(path, encoding="latin-1")
    except OSError as error:
        problems.append(f"coverage data missing: {error}")
        return points
    with handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = LINE_FORMAT.match(text)
            if not match:
                problems.append(f"{path}:{number}: line not understood: {text[:80]!r}")
                continue
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                key, separator, value = part.partition("\x02")
                if not separator:
                    problems.append(f"{path}:{number}: field without value: {part[:40]!r}")
                    continue
                fields[key] = value
            if "t" not in fields:
                problems.append(f"{path}:{number}: point without a type")
                continue
            fields["count"] = int(match.group(2))
            points.append(fields)
    if not points:
        problems.append(f"{path}: no coverage points")
    return points


def line_set(text):
    lines = set()
    for item in text.split(","):
        if not item:
            continue
        low, _, high = item.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path, problems):
    rules = []
    try:
        handle = open(path, encoding="utf-8")
    except OSError as error:
        problems.append(f"exclusion file missing: {error}")
        return rules
    with handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 4 or not columns[3].strip():
                problems.append(f"{path}:{number}: expected file, kind, pattern and reason, tab separated")
                continue
            pattern, kind, source, reason = columns
            kind, _, detail = kind.partition("/")
            if kind not in KINDS:
                problems.append(f"{path}:{number}: unknown kind {kind!r}")
                continue
            try:
                compiled = re.compile(source)
            except re.error as error:
                problems.append(f"{path}:{number}: bad pattern: {error}")
                continue
            rules.append({"file": pattern, "kind": kind, "detail": detail, "source": compiled,
                          "text": source, "reason": reason, "where": number, "used": 0})
    return rules


def unit_map(rtl):
    units = {}
    for listing in sorted(glob.glob(os.path.join(rtl, "*.f"))):
        stem = os.path.basename(listing)[:-2]
        if stem.endswith("_sim") or stem in ("wrc_top", "wrc_sim", "macros"):
            continue
        with open(listing, encoding="utf-8") as handle:
            for entry in handle.read().split():
                if entry.endswith(".v") and "/" not in entry:
                    units.setdefault(os.path.join(rtl, entry), stem)
    return units


def source_lines(path, cache):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                cache[path] = handle.read().split("\n")
        except OSError:
            cache[path] = []
    return cache[path]


def text_of(path, line, cache):
    lines = source_lines(path, cache)
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


def function_lines(path, rules, cache):
    """Lines inside the functions that a function rule names, each with its rule."""
    lines = {}
    for rule in rules:
        if rule["kind"] != "function" or not fnmatch.fnmatch(path, rule["file"]):
            continue
        inside = False
        for number, text in enumerate(source_lines(path, cache), 1):
            if not inside and re.match(r"\s*function\b", text) and rule["source"].search(text):
                inside = True
            if inside:
                lines[number] = rule
                if re.match(r"\s*endfunction\b", text):
                    inside = False
    return lines


def excluded(rules, kind, path, text, detail=""):
    for rule in rules:
        if rule["kind"] != kind or not fnmatch.fnmatch(path, rule["file"]):
            continue
        if rule["detail"] and rule["detail"] != detail:
            continue
        if rule["source"].search(text):
            rule["used"] += 1
            return rule
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--list", type=int, default=400)
    options = parser.parse_args()

    problems = []
    points = parse_data(options.data, problems)
    rules = read_exclusions(options.exclusions, problems)
    units = unit_map(options.rtl)
    shipped = sorted(glob.glob(os.path.join(options.rtl, "*.v")))
    for path in shipped:
        units.setdefault(path, os.path.basename(path)[:-2])
    cache = {}

    # code points of one source place add up over instances
    lines = {}
    branches = {}
    covers = {}
    lines_of = {}
    stale = set()
    seen_files = set()
    for point in points:
        path = point.get("f", "")
        if os.path.isabs(path):
            path = os.path.relpath(path)
        path = os.path.normpath(path)
        kind = point["t"]
        if kind in ("line", "branch") and path in units:
            seen_files.add(path)
            if "l" not in point:
                problems.append(f"{path}: {kind} point without a line")
                continue
            if kind == "line":
                for line in line_set(point.get("S", point["l"])):
                    key = (path, line)
                    lines[key] = max(lines.get(key, 0), point["count"])
            else:
                key = (path, int(point["l"]), point.get("n", ""), point.get("o", ""))
                branches[key] = branches.get(key, 0) + point["count"]
        elif kind in ("user", "covergroup"):
            if not path.startswith(os.path.join(options.rtl, "checkers")):
                continue
            if kind == "user":
                name = point.get("o", "")
            else:
                name = point.get("page", "").partition("/")[2] + "." + point.get("bin", "")
            # keyed by name, so that data of a build before a cover file was edited still merges
            text = "\n".join(source_lines(path, cache))
            label = name if kind == "user" else name.partition(".")[0]
            if not re.search(r"\b" + re.escape(label) + r"\b", text):
                stale.add((path, name))
                continue
            key = (path, name)
            lines_of[key] = min(lines_of.get(key, 1 << 30), int(point.get("l", 0)))
            covers[key] = covers.get(key, 0) + point["count"]
        elif kind not in ("line", "branch", "user", "covergroup", "toggle", "expr"):
            problems.append(f"unknown point type {kind!r} in {path}")

    # a file of instances and continuous assignments only has no point
    for path in shipped:
        procedural = re.search(r"\b(always|initial|function|task)\b", "\n".join(source_lines(path, cache)))
        if path not in seen_files and procedural:
            problems.append(f"{path}: no coverage data")

    # tally per unit
    tally = {}
    per_file = {}
    missed_lines = []
    missed_branches = []
    waived = {"line": 0, "branch": 0}
    in_functions = {}
    for path in set(units):
        in_functions[path] = function_lines(path, rules, cache)
    for (path, line), count in sorted(lines.items()):
        text = text_of(path, line, cache)
        if line in in_functions[path]:
            in_functions[path][line]["used"] += 1
            waived["line"] += 1
            continue
        if excluded(rules, "line", path, text):
            waived["line"] += 1
            continue
        row = tally.setdefault(units[path], [0, 0, 0, 0])
        file_row = per_file.setdefault(path, [0, 0, 0, 0])
        row[1] += 1
        file_row[1] += 1
        if count:
            row[0] += 1
            file_row[0] += 1
        else:
            missed_lines.append(f"{path}:{line}: {text}")
    for (path, line, _, detail), count in sorted(branches.items()):
        text = text_of(path, line, cache)
        if line in in_functions[path]:
            in_functions[path][line]["used"] += 1
            waived["branch"] += 1
            continue
        if excluded(rules, "branch", path, text, detail):
            waived["branch"] += 1
            continue
        row = tally.setdefault(units[path], [0, 0, 0, 0])
        file_row = per_file.setdefault(path, [0, 0, 0, 0])
        row[3] += 1
        file_row[3] += 1
        if count:
            row[2] += 1
            file_row[2] += 1
        else:
            missed_branches.append(f"{path}:{line}: {detail}: {text}")

    print("Line and branch coverage of the shipped RTL")
    print(f"{'unit':<18} {'lines':>16} {'%':>7} {'branches':>16} {'%':>7}")
    total = [0, 0, 0, 0]
    low = []
    for unit in sorted(tally):
        row = tally[unit]
        total = [a + b for a, b in zip(total, row)]
        line_pct, branch_pct = percent(row[0], row[1]), percent(row[2], row[3])
        mark = ""
        if line_pct < options.min or branch_pct < options.min:
            low.append(unit)
            mark = "  below target"
        print(f"{unit:<18} {row[0]:>7} of {row[1]:<6} {line_pct:6.1f}% {row[2]:>7} of {row[3]:<6} "
              f"{branch_pct:6.1f}%{mark}")
    line_pct, branch_pct = percent(total[0], total[1]), percent(total[2], total[3])
    print(f"{'total':<18} {total[0]:>7} of {total[1]:<6} {line_pct:6.1f}% {total[2]:>7} of {total[3]:<6} "
          f"{branch_pct:6.1f}%")
    if line_pct < options.min or branch_pct < options.min:
        low.append("total")
    print(f"excluded: {waived['line']} lines, {waived['branch']} branches")

    print("\nFiles below the target")
    for path in sorted(per_file):
        row = per_file[path]
        file_lines, file_branches = percent(row[0], row[1]), percent(row[2], row[3])
        if file_lines < options.min or file_branches < options.min:
            print(f"  {path:<34} lines {row[0]} of {row[1]} ({file_lines:.1f}%), "
                  f"branches {row[2]} of {row[3]} ({file_branches:.1f}%)")

    print("\nCover points")
    unreached = []
    listed = 0
    for (path, label), count in sorted(covers.items(), key=lambda item: (item[0][0], lines_of[item[0]])):
        name = f"{os.path.basename(path)}:{lines_of[(path, label)]} {label}"
        rule = None
        if not count:
            rule = excluded(rules, "cover", path, label)
        if count:
            state = f"hit {count}"
        elif rule:
            state = f"unreached, listed: {rule['reason']}"
            listed += 1
        else:
            state = "UNREACHED"
            unreached.append(name)
        print(f"  {name}: {state}")
    if not covers:
        problems.append("no cover points in the coverage data")
    if stale:
        print(f"  left out: {len(stale)} points whose label is no longer in its cover file")

    print("\nExclusions")
    for rule in rules:
        state = f"{rule['used']} points" if rule["used"] else "unused, matches nothing"
        print(f"  line {rule['where']}: {rule['file']} {rule['kind']}{'/' + rule['detail'] if rule['detail'] else ''}"
              f" /{rule['text']}/: {state}")

    if missed_lines or missed_branches:
        print("\nUnreached lines and branches")
        for text in (missed_lines + missed_branches)[:options.list]:
            print(f"  {text}")
        extra = len(missed_lines) + len(missed_branches) - options.list
        if extra > 0:
            print(f"  and {extra} more")

    for problem in problems:
        print(f"ERROR {problem}")
    reasons = []
    if low:
        reasons.append(f"below {options.min:g}%: {', '.join(low)}")
    if unreached:
        reasons.append(f"{len(unreached)} cover points unreached")
    if problems:
        reasons.append(f"{len(problems)} data errors")
    print(f"\ncoverage: lines {line_pct:.1f}% ({total[0]} of {total[1]}), branches {branch_pct:.1f}% "
          f"({total[2]} of {total[3]}), cover points {len(covers) - len(unreached) - listed} of {len(covers)} hit, {listed} unreached and listed")
    print("coverage: " + ("FAIL, " + "; ".join(reasons) if reasons else "PASS"))
    return 1 if reasons else 0


if __name__ == "__main__":
    sys.exit(main())
