#!/usr/bin/env python3
import pathlib
import re
import sys


def parse_vh(text):
    values = {}
    text = re.sub(r"\n[ \t]+", " ", text)
    for line in text.split("\n"):
        m = re.match(r"\s*localparam\s+(?:integer|\[(\d+):0\])\s+(\w+)\s*=\s*(.+);", line)
        if not m:
            continue
        width, name, expr = m.groups()
        expr = re.sub(r"(\d+)?'h([0-9A-Fa-f_]+)", lambda g: str(int(g.group(2).replace("_", ""), 16)), expr)
        expr = re.sub(r"(\d+)?'d([0-9_]+)", lambda g: str(int(g.group(2).replace("_", ""))), expr)
        value = eval(expr, {"__builtins__": {}}, dict(values))
        if width is not None:
            value &= (1 << (int(width) + 1)) - 1
        values[name] = value
    return values


out = pathlib.Path(sys.argv[1])
rtl = parse_vh(pathlib.Path("rtl/include/kb_regs.vh").read_text())
# the encodings that software sees in STATUS, MODE and the cause bits, not the internal symbol tags
enums = parse_vh(pathlib.Path("rtl/include/kb_enums.vh").read_text())
rtl.update({name: value for name, value in enums.items()
            if name.startswith(("SEQ_", "EA_MODE_", "FMT_", "CAUSE_")) or name == "NUM_CAUSES"})
c_values = {}
for row in (out / "c_macros.txt").read_text().split("\n"):
    if row.strip():
        name, value = row.split()
        c_values[name] = int(value)

errors = []
for name, value in rtl.items():
    c_name = "KB_" + name
    if c_name not in c_values:
        errors.append(f"{c_name} missing from the C header")
    elif c_values[c_name] != value:
        errors.append(f"{c_name} is {c_values[c_name]}, the RTL has {value}")
for c_name in c_values:
    if c_name[3:] not in rtl:
        errors.append(f"{c_name} has no counterpart in the RTL")

for line in errors:
    print(line)
print(f"{'PASS' if not errors else 'FAIL'} regmap header: {len(rtl)} names compared, {len(errors)} errors")
sys.exit(1 if errors else 0)
