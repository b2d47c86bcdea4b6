# =============================================================================
# mutant_lines.py : list the logic lines of RTL files that a fault may hit
# =============================================================================
# Prints file<TAB>line<TAB>kind<TAB>text, kind control or data. Assertions,
# comments, declarations, parameters and loop headers are left out.
import re
import sys

SKIP = re.compile(r"^\s*(//|input|output|inout|logic|localparam|parameter|typedef|module|"
                  r"import|function|return|for \(|genvar|end|begin|`|\.[A-Z_]+\s*\()")
OPERATOR = re.compile(r"==|!=|<=|>=|&&|\|\||\s[<>]\s|\s[+-]\s|~|!|1'b[01]")
CONTROL = re.compile(r"if \(|valid|ready|_q <=|state|case|done|busy|full|empty")

for path in sys.argv[1:]:
    in_check = False
    for number, text in enumerate(open(path).read().split("\n"), 1):
        if re.match(r"^\s*`ifndef SYNTHESIS", text):
            in_check = True
        if in_check:
            if re.match(r"^\s*`endif", text):
                in_check = False
            continue
        if SKIP.match(text) or not OPERATOR.search(text.split("//")[0]):
            continue
        kind = "control" if CONTROL.search(text) else "data"
        print(f"{path}\t{number}\t{kind}\t{text}")
