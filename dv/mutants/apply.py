"""Replaces one drawn line of a copied RTL file by its mutant; fails when the line is gone or ambiguous."""
import os
import sys

path, line = sys.argv[1], int(sys.argv[2])
old, new = os.environ["OLD"], os.environ["NEW"]
lines = open(path).read().split("\n")
index = line - 1
if not (0 <= index < len(lines) and lines[index] == old):
    matches = [number for number, text in enumerate(lines) if text == old]
    if len(matches) != 1:
        sys.exit(1)
    index = matches[0]
lines[index] = new
open(path, "w").write("\n".join(lines))
