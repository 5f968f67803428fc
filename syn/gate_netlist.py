#!/usr/bin/env python3
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|[\w$]+)")


def modules(path):
    found = []
    current = None
    with open(path) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                current = [match.group(1), [line]]
            elif current is not None:
                current[1].append(line)
                if line.startswith("endmodule"):
                    found.append((current[0], "".join(current[1])))
                    current = None
    if current is not None:
        sys.exit(f"gate netlist: module {current[0]} of {path} has no end")
    if not found:
        sys.exit(f"gate netlist: no module in {path}")
    return found


def main():
    # the unit netlists share modules such as the ram wrappers, which must agree
    seen = {}
    for path in sys.argv[1:]:
        for name, text in modules(path):
            if name in seen:
                if seen[name] != text:
                    sys.exit(f"gate netlist: module {name} differs in {path}")
                continue
            seen[name] = text
            sys.stdout.write(text)


if __name__ == "__main__":
    main()
