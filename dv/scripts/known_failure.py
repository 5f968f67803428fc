#!/usr/bin/env python3
# exit status 0 when a failed test printed exactly the failure lines its known-issue rows allow
import argparse
import re
import sys

# testbench verdicts and checker reports, verilator run-time messages, compiler and make errors,
# and what the shell or the c runtime prints when a process dies
FAILURE_PATTERNS = [
    r"\b(FAIL|FAILED|ERROR|MISMATCH)\b",
    r"%(Error|Fatal)",
    r"%Warning:",
    r"(^|: )(fatal )?error:",
    r"^make(\[[0-9]+\])?: \*\*\* ",
    r"Segmentation fault|Aborted|core dumped|Killed|Terminated|Bus error|Floating point exception"
    r"|Illegal instruction|terminate called|Assertion .* failed",
]

# a line opened by an upper-case tag is a checker report, unless the tag is one of these
TAG = r"^[A-Z][A-Z0-9_]+[ :]"
REPORT_TAGS = ("PASS ", "PASS:", "CHECK ", "NOT TAKEN ")

KINDS = ("exact", "regex")
SHOWN = 20


def is_failure(line):
    if re.match(TAG, line) and not line.startswith(REPORT_TAGS):
        return True
    return any(re.search(pattern, line) for pattern in FAILURE_PATTERNS)


def read_rows(path, test):
    allowed = []
    problems = []
    with open(path, encoding="utf-8") as rows:
        for number, row in enumerate(rows, 1):
            row = row.rstrip("\r\n")
            if not row or row.startswith("#"):
                continue
            fields = row.split("\t", 2)
            if fields[0] != test:
                continue
            if len(fields) == 2:
                continue
            if len(fields) != 3 or fields[1] not in KINDS or not fields[2]:
                problems.append("row %d of %s is neither a reason nor an allowed line" % (number, path))
                continue
            if fields[1] == "regex":
                try:
                    allowed.append((fields[1], fields[2], re.compile(fields[2])))
                except re.error as error:
                    problems.append("row %d of %s: %s" % (number, path, error))
            else:
                allowed.append((fields[1], fields[2], None))
    return allowed, problems


def matches(entry, line):
    kind, text, pattern = entry
    if kind == "exact":
        return line == text
    return pattern.fullmatch(line) is not None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--log", required=True)
    args = parser.parse_args()

    allowed, problems = read_rows(args.list, args.test)
    if not allowed and not problems:
        problems.append("no allowed failure lines are listed for it")

    with open(args.log, encoding="utf-8", errors="replace") as log:
        failures = [line.rstrip() for line in log if is_failure(line.rstrip())]

    unlisted = [line for line in failures if not any(matches(entry, line) for entry in allowed)]
    missing = [entry for entry in allowed if not any(matches(entry, line) for line in failures)]

    if problems or unlisted or missing:
        for problem in problems:
            print(problem)
        for line in unlisted[:SHOWN]:
            print("unlisted failure line: %s" % line)
        if len(unlisted) > SHOWN:
            print("and %d more unlisted failure lines" % (len(unlisted) - SHOWN))
        for kind, text, _ in missing:
            print("allowed line not printed (%s): %s" % (kind, text))
        return 1

    for line in failures:
        print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
