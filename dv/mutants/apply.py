#!/usr/bin/env python3
"""Apply one mutant row to a copy of a source file."""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(f"line {number} of {path} no longer reads: {old}")
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
