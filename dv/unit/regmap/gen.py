#!/usr/bin/env python3
import pathlib
import re
import subprocess
import sys

out = pathlib.Path(sys.argv[1])
out.mkdir(parents=True, exist_ok=True)
header = pathlib.Path("sw/kb_regs.h").read_text()
names = re.findall(r"^#define (KB_\w+) ", header, re.M)
names = [n for n in names if n != "KB_REGS_H"]

shadowed = [
    "MODE", "CD", "FRAME", "TRAIN", "IC_SKEW_INT", "IC_SKEW_FRAC", "IC_GAIN", "TR_GAIN",
    "EQ", "EQ_CONS", "FR", "CPR", "LOSS", "TONE", "SETTLE", "TIMEOUT0", "TIMEOUT1",
    "TIMEOUT2", "TIMEOUT3", "FFT_SCALE0", "FFT_SCALE1", "EQ_ADAPT", "TR_ACQ",
]
reset_name = {"TIMEOUT0": "TIMEOUT", "TIMEOUT1": "TIMEOUT", "TIMEOUT2": "TIMEOUT",
              "FFT_SCALE0": "FFT_SCALE0", "FFT_SCALE1": "FFT_SCALE1"}
# the testbench holds the small build, so EQ takes the reset of that build
reset_macro = {"EQ": "KB_REG_EQ_RESET_S32"}
mask_name = {"TIMEOUT0": "TIMEOUT", "TIMEOUT1": "TIMEOUT", "TIMEOUT2": "TIMEOUT",
             "FFT_SCALE0": "FFT_SCALE", "FFT_SCALE1": "FFT_SCALE"}

lines = ['#include <stdio.h>', '#include "kb_regs.h"', "int main(void) {",
         '  FILE *macros = fopen(MACROS, "w");', '  FILE *regs = fopen(REGS, "w");']
for name in names:
    lines.append(f'  fprintf(macros, "{name} %lld\\n", (long long)({name}));')
for reg in shadowed:
    r = reset_name.get(reg, reg)
    m = mask_name.get(reg, reg)
    reset = reset_macro.get(reg, f"KB_REG_{r}_RESET")
    lines.append(f'  fprintf(regs, "%x %x %x\\n", (unsigned)KB_REG_{reg}, '
                 f'(unsigned){reset}, (unsigned)KB_REG_{m}_MASK);')
lines += ["  fclose(macros);", "  fclose(regs);", "  return 0;", "}"]
source = out / "regmap_dump.c"
source.write_text("\n".join(lines) + "\n")
binary = out / "regmap_dump"
subprocess.run(["gcc", "-O1", "-Isw", f'-DMACROS="{out / "c_macros.txt"}"',
                f'-DREGS="{out / "regs.txt"}"', str(source), "-o", str(binary)], check=True)
subprocess.run([str(binary)], check=True)
