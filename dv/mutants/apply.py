"""Replaces the first occurrence of OLD with NEW on one line of a file copy."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit(1)
text[line - 1] = text[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(text))
