#!/usr/bin/env python3
import os
import re
import subprocess
import sys
from pathlib import Path

CLOCKS = {"clk": 2.604, "pclk": 10.0}
RESETS = {"rst_n", "presetn"}
RESET_CYCLES = 8
RUN_CYCLES = 16
# The read port of a RAM returns the array contents, which no reset clears, so it is
# left out. The block has no control output to check.
ARRAY_OUTPUTS = {"kb_ram_1r1w": {"rdata"}}


def read_ports(netlist, top):
    text = netlist.read_text()
    module = re.search(rf"^module {re.escape(top)}\s*\((.*?)\);(.*?)^endmodule", text, re.M | re.S)
    if not module:
        sys.exit(f"no module {top} in {netlist}")
    ports = []
    for line in module.group(2).splitlines():
        found = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", line)
        if found:
            direction, msb, lsb, name = found.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb else 1
            ports.append((direction, name, width))
        elif re.match(r"\s*(input|output|inout)\b", line):
            sys.exit(f"cannot parse port line: {line.strip()}")
    if not ports:
        sys.exit(f"no ports found in {top}")
    return ports


def testbench(top, ports):
    inputs = [port for port in ports if port[0] == "input"]
    skipped = ARRAY_OUTPUTS.get(top, set())
    outputs = [port for port in ports if port[0] == "output" and port[1] not in skipped]
    missing = [name for name in CLOCKS if name not in [port[1] for port in inputs]]
    if "clk" in missing:
        sys.exit(f"{top} has no clk input")
    lines = ["`timescale 1ns / 1ps", "module reset_x_tb;"]
    for direction, name, width in ports:
        lines.append(f"  {'reg' if direction == 'input' else 'wire'} [{width - 1}:0] {name};")

    # clocks toggle, data inputs idle at zero, resets asserted from time zero
    for name, period in CLOCKS.items():
        if name not in missing:
            lines.append(f"  initial {name} = 1'b0;")
            lines.append(f"  always #{period / 2:.3f} {name} = ~{name};")
    for _, name, width in inputs:
        if name in RESETS:
            lines.append(f"  initial {name} = 1'b0;")
        elif name not in CLOCKS:
            lines.append(f"  initial {name} = {width}'d0;")

    connections = ",\n".join(f"    .{name}({name})" for _, name, _ in ports)
    lines.append(f"  {top} dut (\n{connections}\n  );")

    slow = max(CLOCKS[name] for name in CLOCKS if name not in missing)
    lines.append("  integer unknown;")
    lines.append("  initial begin")
    lines.append("    unknown = 0;")
    lines.append(f"    #{RESET_CYCLES * slow:.3f};")
    for _, name, _ in inputs:
        if name in RESETS:
            lines.append(f"    {name} = 1'b1;")
    lines.append(f"    #{RUN_CYCLES * slow:.3f};")
    for _, name, _ in outputs:
        lines.append(f"    if (^{name} === 1'bx) begin")
        lines.append(f"      $display(\"unknown %b on {name}\", {name});")
        lines.append("      unknown = unknown + 1;")
        lines.append("    end")
    if skipped:
        lines.append(f"    $display(\"array outputs not checked: {' '.join(sorted(skipped))}\");")
    lines.append(f"    $display(\"outputs checked {len(outputs)}, unknown %0d\", unknown);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def cell_models():
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        sys.exit("FLOW_HOME is not set")
    cells = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    # routed netlists of the boxed blocks, each under its model cell name
    boxes = [Path(path) for path in os.environ.get("BOX_NETLISTS", "").split()]
    missing = [str(path) for path in boxes if not path.exists()]
    if missing:
        sys.exit(f"box netlist missing: {missing[0]}")
    return sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"] + boxes


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: reset_x.py NETLIST TOP WORK_DIR")
    netlist, top, work = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    if not netlist.exists():
        sys.exit(f"{netlist} is missing")
    models = cell_models()
    macros = [Path(line.strip()) for line in Path("rtl/macros.f").read_text().splitlines()
              if line.strip().endswith(".v")]

    work.mkdir(parents=True, exist_ok=True)
    bench = work / "reset_x_tb.v"
    bench.write_text(testbench(top, read_ports(netlist, top)))
    image = work / "reset_x.vvp"
    subprocess.run(["iverilog", "-g2005", "-o", str(image), "-s", "reset_x_tb", str(bench),
                    str(netlist)] + [str(path) for path in models + macros], check=True)
    run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True, timeout=1800)
    print(run.stdout, end="")
    summary = re.search(r"^outputs checked (\d+), unknown (\d+)$", run.stdout, re.M)
    if run.returncode != 0 or not summary:
        sys.exit(f"simulation did not finish: {run.stderr.strip()[:200]}")
    sys.exit(1 if int(summary.group(2)) else 0)


if __name__ == "__main__":
    main()
