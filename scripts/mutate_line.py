# =============================================================================
# mutate_line.py : apply the first matching fault operator to one line
# =============================================================================
import re
import sys

# fixed operator list, tried in this order
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (">=", ">"), ("<=", "<"), (" < ", " <= "), (" > ", " >= "),
    (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
    ("!", ""), ("~", ""),
]

line = sys.argv[1]
code, sep, comment = line.partition("//")

# hide the nonblocking assignment so that it is never taken for a compare
masked = code
assign = re.match(r"^\s*[\w\[\]\.:'+\- ]+?\s*<=\s", code)
if assign:
    at = code.index("<=", 0, assign.end())
    masked = code[:at] + "\0\0" + code[at + 2:]

for old, new in OPERATORS:
    at = masked.find(old)
    if old == "!" and at >= 0 and masked[at:at + 2] == "!=":
        at = masked.find("!", at + 2)
    if at >= 0:
        print(code[:at] + new + code[at + len(old):] + sep + comment)
        break
