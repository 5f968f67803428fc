#!/usr/bin/env python3
import re
import sys

# ports of a cut run's top that only pass a signal from one cut unit to another: an output bit
# connected straight to an input bit, and an input bit with no other load. reads the top module
# of an rtlil dump with single-bit ports and prints the port names, one a line.
NAME = re.compile(r"\\(\S+)")


def main():
    path, top = sys.argv[1], sys.argv[2]
    direction = {}
    pairs = []
    used = set()
    inside = False
    for line in open(path):
        if line.startswith("module "):
            inside = line.split()[1] == "\\" + top
            continue
        if not inside:
            continue
        if line.startswith("end"):
            break
        words = line.split()
        if words[:1] == ["wire"]:
            for kind in ("input", "output"):
                if kind in words:
                    name = words[-1].lstrip("\\")
                    if "width" in words:
                        sys.exit(f"cut: port {name} of {top} is wider than one bit")
                    direction[name] = kind
        elif line.startswith("  connect ") and len(words) == 3 and all(w.startswith("\\") for w in words[1:]):
            pairs.append((words[1].lstrip("\\"), words[2].lstrip("\\")))
        elif line.startswith("  connect ") or line.startswith("    connect "):
            used.update(NAME.findall(line))
    if not direction:
        sys.exit(f"cut: no port of {top} in {path}")
    passed = []
    for left, right in pairs:
        if direction.get(left) == "output" and direction.get(right) == "input":
            passed.append(left)
        else:
            used.update((left, right))
    removed = set(passed)
    inputs = {right for left, right in pairs if left in removed} - {"clk", "rst_n"}
    for name in sorted(removed) + sorted(inputs - used):
        print(name)


if __name__ == "__main__":
    main()
