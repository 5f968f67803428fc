#!/usr/bin/env python3
"""Compare the register tables of doc/registers.rst with sw/wrc_regs.h through a generated C check."""

import re
import subprocess
import sys
from pathlib import Path


def list_tables(text):
    """Yield (header, rows) for every list-table, each row a list of cell strings."""
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].strip().startswith(".. list-table::"):
            index += 1
            rows = []
            while index < len(lines) and (lines[index].strip() == "" or lines[index].startswith("   ")):
                line = lines[index]
                if line.startswith("   * - "):
                    rows.append([line[7:].strip()])
                elif line.startswith("     - "):
                    rows[-1].append(line[7:].strip())
                elif line.startswith("       ") and rows:
                    rows[-1][-1] += " " + line.strip()
                index += 1
            if rows:
                yield rows[0], rows[1:]
        else:
            index += 1


def literal(cell):
    match = re.search(r"``(0x[0-9A-Fa-f]+)``", cell)
    return int(match.group(1), 16) if match else None


def fields(cell):
    """Return (high, low, name) for every ``bits`` NAME entry of a fields cell."""
    result = []
    for match in re.finditer(r"``(\d+)(?::(\d+))?``\s+([A-Z][A-Z0-9_]*)", cell):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        result.append((high, low, match.group(3)))
    return result


def mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def main():
    root = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    build = Path(sys.argv[2]) if len(sys.argv) > 2 else Path("build/regs/map")
    text = (root / "doc/registers.rst").read_text()
    checks = []

    def check(expression, value, what):
        checks.append((expression, value, what))

    tables = list(list_tables(text))
    seen = {"global": 0, "zone": 0, "irq": 0}
    for header, rows in tables:
        if header[:5] == ["address", "name", "access", "reset", "fields"]:
            for row in rows:
                address, name, _access, reset, cells = row
                macro = "WRC_" + name
                check(macro, literal(address), name + " address")
                check(macro + "_RESET", literal(reset), name + " reset")
                for high, low, field in fields(cells):
                    if name == "ZONE_GEN":
                        zone = int(field[-1])
                        check(f"WRC_ZONE_GEN_GEN_SHIFT({zone})", low, field + " shift")
                        check(f"WRC_ZONE_GEN_GEN_MASK({zone})", mask(high, low), field + " mask")
                    elif name == "COUNT_CLEAR":
                        check(f"WRC_COUNT_CLEAR_{field}", mask(high, low), field + " bit")
                    elif field == "COUNT" or name.startswith("IRQ_"):
                        continue
                    else:
                        check(f"{macro}_{field}_SHIFT", low, f"{name}.{field} shift")
                        check(f"{macro}_{field}_MASK", mask(high, low), f"{name}.{field} mask")
                seen["global"] += 1
        elif header[:4] == ["offset", "name", "reset", "fields"]:
            for row in rows:
                offset, name, reset, cells = row[:4]
                seen["zone"] += 1
                if name.startswith("TAP"):
                    for j in range(16):
                        check(f"WRC_ZONE_TAP({j})", 0x40 + 4 * j, f"TAP{j} offset")
                        check(f"WRC_ZONE_TAP_RESET({j})", 0x400 if j == 8 else 0, f"TAP{j} reset")
                    check("WRC_ZONE_TAP_TAP_SHIFT", 0, "TAP shift")
                    check("WRC_ZONE_TAP_TAP_MASK", mask(11, 0), "TAP mask")
                elif name.startswith("NP_PRED"):
                    for c in range(8):
                        check(f"WRC_ZONE_NP_PRED({c})", 0xA0 + 4 * c, f"NP_PRED{c} offset")
                    check("WRC_ZONE_NP_PRED_RESET", literal(reset), "NP_PRED reset")
                    for high, low, field in fields(cells):
                        check(f"WRC_ZONE_NP_PRED_{field}_SHIFT", low, f"NP_PRED.{field} shift")
                        check(f"WRC_ZONE_NP_PRED_{field}_MASK", mask(high, low), f"NP_PRED.{field} mask")
                elif name.startswith("NP_VAR"):
                    for k in range(2):
                        check(f"WRC_ZONE_NP_VAR({k})", 0xC0 + 4 * k, f"NP_VAR{k} offset")
                    check("WRC_ZONE_NP_VAR_RESET", literal(reset), "NP_VAR reset")
                    if "``8 * i + 6 : 8 * i`` VAR" not in cells:
                        check("0", 1, "NP_VAR field layout not recognized")
                    for c in range(8):
                        check(f"WRC_ZONE_NP_VAR_VAR_SHIFT({c})", 8 * (c % 4), f"VAR{c} shift")
                        check(f"WRC_ZONE_NP_VAR_VAR_MASK({c})", mask(8 * (c % 4) + 6, 8 * (c % 4)),
                              f"VAR{c} mask")
                else:
                    macro = "WRC_ZONE_" + name
                    check(macro, literal(offset), name + " offset")
                    check(macro + "_RESET", literal(reset), name + " reset")
                    for high, low, field in fields(cells):
                        check(f"{macro}_{field}_SHIFT", low, f"{name}.{field} shift")
                        check(f"{macro}_{field}_MASK", mask(high, low), f"{name}.{field} mask")
        elif header[:3] == ["bit", "name", "set when"]:
            for row in rows:
                bit, name = int(row[0]), row[1]
                check(f"WRC_IRQ_{name}", 1 << bit, f"interrupt {name}")
                seen["irq"] += 1
            check("WRC_IRQ_ALL", sum(1 << int(row[0]) for row in rows), "interrupt mask")

    if seen["global"] < 20 or seen["zone"] < 10 or seen["irq"] < 15:
        print(f"FAIL check_regmap: tables not found in the document ({seen})")
        return 1

    build.mkdir(parents=True, exist_ok=True)
    program = build / "regmap_check.c"
    with program.open("w") as out:
        out.write('#include <stdio.h>\n#include "wrc_regs.h"\n\nint main(void) {\n  int errors = 0;\n')
        for expression, value, what in checks:
            if value is None:
                out.write(f'  printf("no value in the document for {what}\\n");\n  errors++;\n')
                continue
            out.write(
                f"  if ((unsigned long)({expression}) != {value}ul) {{\n"
                f'    printf("{what}: header %#lx, document {value:#x}\\n", (unsigned long)({expression}));\n'
                "    errors++;\n  }\n")
        out.write(f'  printf("%d of {len(checks)} header values differ from the document\\n", errors);\n')
        out.write("  return errors != 0;\n}\n")
    binary = build / "regmap_check"
    compiled = subprocess.run(["gcc", "-O0", "-Wall", "-Werror", "-I", str(root / "sw"), "-o", str(binary),
                               str(program)])
    if compiled.returncode != 0:
        print("FAIL check_regmap: the header lacks a macro the document names")
        return 1
    ran = subprocess.run([str(binary)])
    if ran.returncode != 0:
        print("FAIL check_regmap")
        return 1
    print(f"PASS check_regmap: {len(checks)} values, {seen['global']} global and status registers, "
          f"{seen['zone']} zone bank rows, {seen['irq']} interrupt sources")
    return 0


if __name__ == "__main__":
    sys.exit(main())
