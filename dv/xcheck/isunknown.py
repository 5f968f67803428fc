#!/usr/bin/env python3
"""Writes an Icarus monitor that runs the checkers' $isunknown assertions.

Icarus takes neither bind nor concurrent assertions, so every assertion of a
bound checker that tests $isunknown is rewritten as a clocked check on
hierarchical names, once for each instance of the bound module. An assertion
whose form or names cannot be rewritten is listed as not taken. The check is
written as a reduction XOR compared with X, because Icarus 13 returns 1 from
$isunknown of a concatenation of hierarchical names even when every bit is
known.

usage: isunknown.py testbench_top dut_instance hierarchy.txt checker.sv... > monitor.v
"""
import re
import sys

IDENT = re.compile(r"(?<![\w'$.])([A-Za-z_]\w*)((?:\[[^\]]*\]|\.[A-Za-z_]\w*)*)")
KEYWORDS = {"posedge", "negedge", "or", "and", "not"}


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def balanced(text, start):
    """index just past the parenthesis that closes the one at start"""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    raise ValueError("unbalanced parentheses")


def split_top(text, separator=","):
    parts, depth, current = [], 0, ""
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == separator and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    if current.strip():
        parts.append(current)
    return parts


def binds(text):
    found = []
    for match in re.finditer(r"\bbind\s+(\w+)\s+(\w+)\s*", text):
        position = match.end()
        if text[position] == "#":
            position = balanced(text, text.index("(", position))
        name = re.match(r"\s*(\w+)\s*", text[position:])
        position += name.end()
        end = balanced(text, position)
        connections = {}
        for item in split_top(text[position + 1:end - 1]):
            port = re.match(r"\s*\.(\w+)\s*\((.*)\)\s*$", item, flags=re.S)
            if port:
                connections[port.group(1)] = " ".join(port.group(2).split())
        found.append((match.group(1), match.group(2), connections))
    return found


def assertions(text, checker):
    body = re.search(r"\bmodule\s+%s\b(.*?)\bendmodule\b" % checker, text, flags=re.S).group(1)
    for match in re.finditer(r"(\w+)\s*:\s*assert\s+property\s*\(", body):
        end = balanced(body, match.end() - 1)
        prop = " ".join(body[match.end():end - 1].split())
        if "$isunknown" in prop:
            yield match.group(1), prop


def prefixed(expression, scope, ports=None):
    """expression with every name given its hierarchical path; None when a name is not known"""
    missing = []

    def swap(match):
        name, tail = match.group(1), match.group(2)
        if name in KEYWORDS or name.startswith("$"):
            return match.group(0)
        if ports is not None:
            if name not in ports:
                missing.append(name)
                return match.group(0)
            return "(" + ports[name] + ")" + tail
        return scope + "." + name + tail

    result = IDENT.sub(swap, expression)
    return None if missing else result, missing


def main():
    top, dut, hierarchy_file = sys.argv[1:4]
    instances = {}
    for line in open(hierarchy_file):
        module = re.search(r'Module="(\w+)" Instance="([^"]+)"', line)
        if module:
            path = module.group(2).split(".", 1)
            scope = top + "." + dut + ("." + path[1] if len(path) > 1 else "")
            instances.setdefault(module.group(1), []).append(scope)

    checks, skipped = [], []
    for path in sys.argv[4:]:
        text = strip_comments(open(path).read())
        for module, checker, connections in binds(text):
            for label, prop in assertions(text, checker):
                shape = re.match(r"@\(posedge (\w+)\) disable iff \(!(\w+)\) (?:(.*?) \|-> )?"
                                 r"!\$isunknown\((.*)\)$", prop)
                if not shape or shape.group(1) not in connections or shape.group(2) not in connections:
                    skipped.append((checker, label, "property form not rewritten: " + prop))
                    continue
                reset = connections[shape.group(2)]
                condition = shape.group(3) or "1'b1"
                operand = shape.group(4)
                for scope in instances.get(module, []):
                    pieces = []
                    for expression in (reset, condition, operand):
                        local, missing = prefixed(expression, None, connections)
                        if local is None:
                            break
                        full, missing = prefixed(local, scope)
                        pieces.append(full)
                    if len(pieces) < 3:
                        skipped.append((checker, label, "names that are not checker ports: " +
                                        ", ".join(sorted(set(missing)))))
                        break
                    checks.append((checker, label, scope, pieces))
                if module not in instances:
                    skipped.append((checker, label, "no instance of " + module))

    out = ["// written by dv/xcheck/isunknown.py from the bound checkers; do not edit",
           "module xcheck_isunknown;",
           "  integer failures;",
           "  integer active[0:%d];" % max(len(checks) - 1, 0),
           "  integer index;",
           "  initial begin",
           "    failures = 0;",
           "    for (index = 0; index < %d; index = index + 1) active[index] = 0;" % len(checks),
           "  end"]
    for number, (checker, label, scope, (reset, condition, operand)) in enumerate(checks):
        out += ["  always @(posedge %s.clk) begin" % top,
                "    if ((%s) === 1'b1 && (%s) === 1'b1) begin" % (reset, condition),
                "      active[%d] = active[%d] + 1;" % (number, number),
                "      if ((^(%s)) === 1'bx) begin" % operand,
                "        failures = failures + 1;",
                '        $display("FAIL isunknown %s.%s in %s at %%0t", $time);' % (checker, label, scope),
                "      end",
                "    end",
                "  end"]
    out += ["  final begin"]
    for number, (checker, label, scope, _) in enumerate(checks):
        out.append('    $display("CHECK %s.%s %s active %%0d cycles", active[%d]);'
                   % (checker, label, scope, number))
    for checker, label, reason in skipped:
        out.append('    $display("NOT TAKEN %s.%s: %s");' % (checker, label, reason.replace('"', "'")))
    out += ['    $display("%%0s isunknown: %d checks, %d not taken, %%0d failures",'
            ' failures == 0 ? "PASS" : "FAIL", failures);' % (len(checks), len(skipped)),
            "  end",
            "endmodule"]
    print("\n".join(out))


if __name__ == "__main__":
    main()
