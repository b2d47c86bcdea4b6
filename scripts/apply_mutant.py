# =============================================================================
# apply_mutant.py : put one mutant line into a copy of the sources
# =============================================================================
# usage: apply_mutant.py <file> <line> <old text> <new text>
# The row's line number is where the old text was drawn. When later edits
# moved it, the nearest line holding exactly the old text is taken. Exits 1
# when no line holds the old text any more.
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split("\n")
hits = [i for i, t in enumerate(text) if t == old]
if not hits:
    sys.exit(1)
at = min(hits, key=lambda i: (abs(i - (line - 1)), i))
text[at] = new
open(path, "w").write("\n".join(text))
