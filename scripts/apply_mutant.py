# =============================================================================
# apply_mutant.py : put one mutant line into a copy of the sources
# =============================================================================
# usage: apply_mutant.py <file> <line> <old text> <new text>
# Exits 1 when the line no longer holds the old text.
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split("\n")
if line > len(text) or text[line - 1] != old:
    sys.exit(1)
text[line - 1] = new
open(path, "w").write("\n".join(text))
