#!/usr/bin/env python3
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
line = lines[number - 1]
code, sep, comment = line.partition("//")
if code.strip() != old:
    sys.exit(1)
lines[number - 1] = code.replace(old, new, 1) + sep + comment
open(path, "w").write("\n".join(lines))
