#!/usr/bin/env python3
import argparse
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
HEADER = "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"

# fixed operator list, tried in order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    ("~", ""),
    ("!", ""),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|last|first|count|full|empty|sos|eos|cws|cwe|abort|hit|busy|done|start|pending|drop)\w*",
    re.IGNORECASE,
)
SKIP = re.compile(r"^\s*(//|input|output|inout|wire|reg|localparam|parameter|module|endmodule|`|\)|\(|assert|cover|bind|for\b|genvar|integer)")


def candidates(files, klass):
    rows = []
    for path in files:
        text = pathlib.Path(path).read_text().splitlines()
        for number, line in enumerate(text, 1):
            if SKIP.match(line) or "<=" not in line and "=" not in line and "if" not in line:
                continue
            code = line.split("//")[0]
            if mutate(code) is None:
                continue
            is_control = bool(CONTROL_WORDS.search(code))
            if (klass == "control") == is_control:
                rows.append(f"{path}:{number}")
    return rows


ASSIGN = re.compile(r"^\s*[\w\[\]:.+\-*{}, ]+?\s*(<=|=)(?!=)")


def mutable_start(code):
    # the assignment operator itself is never mutated
    match = ASSIGN.match(code)
    return match.end() if match else 0


def mutate(code):
    start = mutable_start(code)
    for old, new in OPERATORS:
        position = code.find(old, start)
        if position >= 0:
            return old, new, position
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="watershed")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    # rows are drawn once and never redrawn; a later draw only appends
    existing = TABLE.read_text().splitlines()[1:]
    taken = {(r.split("\t")[3], r.split("\t")[4]) for r in existing if r}
    # ids follow the highest one, because rows whose lines are gone leave gaps
    next_id = max((int(r.split("\t")[0][1:]) for r in existing if r), default=0) + 1

    rows = []
    control = (args.count + 1) // 2
    for klass, count in (("control", control), ("data", args.count - control)):
        pool = [c for c in candidates(args.files, klass) if tuple(c.rsplit(":", 1)) not in taken]
        drawn = subprocess.run(
            ["bash", "-c", f"shuf -n {count} --random-source=<(yes {args.seed}-{args.unit}-{klass})"],
            input="\n".join(pool) + "\n", capture_output=True, text=True, check=True,
        ).stdout.split()
        for item in drawn:
            path, number = item.rsplit(":", 1)
            line = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            code = line.split("//")[0]
            old, new, start = mutate(code)
            old_text = code.strip()
            new_text = (code[:start] + new + code[start + len(old):]).strip()
            rows.append(f"M{next_id:02d}\t{args.unit}\t{klass}\t{path}\t{number}\t{old_text}\t{new_text}\t{args.test}\n")
            next_id += 1

    with TABLE.open("a") as table:
        table.writelines(rows)
    sys.stdout.writelines(rows)


if __name__ == "__main__":
    main()
