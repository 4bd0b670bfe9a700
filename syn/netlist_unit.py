#!/usr/bin/env python3
import re
import subprocess
import sys
from pathlib import Path

from reset_x import cell_models

HEADER = re.compile(r"^\s*module\s+(\w+)\s*(#\s*\((.*?)\))?\s*\((.*?)\)\s*;", re.M | re.S)
PARAMETER = re.compile(r"parameter\s+(?:integer\s+|real\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^,]+?)\s*(?:,|$)",
                       re.S)
PORT = re.compile(r"\b(input|output|inout)\s+(?:wire\s+|reg\s+)?(?:signed\s+)?(?:\[([^\]]*)\]\s*)?(\w+)")


def file_list(path, seen=None):
    # verilator file lists: sources, +incdir+ and nested -f, other options skipped
    seen = seen if seen is not None else set()
    sources, includes = [], []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("+incdir+"):
            includes += line[len("+incdir+"):].split("+")
        elif line.startswith("-f "):
            nested = line[3:].strip()
            if nested not in seen:
                seen.add(nested)
                more_sources, more_includes = file_list(nested, seen)
                sources += more_sources
                includes += more_includes
        elif not line.startswith("-"):
            sources.append(line)
    return sources, includes


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def evaluate(text, values):
    # integer expressions of parameters only, as in the port ranges of the RTL
    if not re.fullmatch(r"[\w\s+\-*/%()]+", text):
        sys.exit(f"cannot read the expression {text}")
    try:
        return int(eval(text.replace("/", "//"), {"__builtins__": {}}, dict(values)))
    except Exception:
        sys.exit(f"cannot evaluate the expression {text}")


def width(range_text, values):
    if not range_text:
        return 1
    bounds = range_text.split(":")
    if len(bounds) != 2:
        sys.exit(f"cannot read the port range [{range_text}]")
    msb, lsb = (evaluate(bound, values) for bound in bounds)
    return abs(msb - lsb) + 1


def slice_ports(ports, parameters, layout_params, name):
    # a port whose width doubles with the slice count is cut per copy, one that keeps its width is shared
    values = {}
    for parameter, default in parameters:
        values[parameter] = evaluate(layout_params.get(parameter, default), values)
    doubled = dict(values, **{name: 2 * values[name]})
    cuts = {}
    for direction, range_text, port in ports:
        single, double = width(range_text, values), width(range_text, doubled)
        if double == 2 * single:
            cuts[port] = single
        elif double != single or direction != "input":
            sys.exit(f"port {port} is neither cut per {name} nor a shared input")
    return values[name], cuts


def shim(top, rtl_text, layout_params, slice_name=None, copies=1):
    header = None
    for found in HEADER.finditer(strip_comments(rtl_text)):
        if found.group(1) == top:
            header = found
    if not header:
        sys.exit(f"no ANSI header of {top} found")
    parameter_text = header.group(3) or ""
    port_text = header.group(4)
    parameters = PARAMETER.findall(parameter_text)
    port_fields = PORT.findall(port_text)
    ports = [name for _, _, name in port_fields]
    if not ports:
        sys.exit(f"no ports parsed in the header of {top}")
    unknown = set(layout_params) - {name for name, _ in parameters}
    if unknown:
        sys.exit(f"{top} has no parameter {', '.join(sorted(unknown))}")

    # The layout was built from the given values and the defaults of the rest, so an
    # instance takes the netlist only when its parameters equal those.
    match = " && ".join(f"({name} == ({layout_params.get(name, default)}))" for name, default in parameters)
    connections = ",\n".join(f"          .{name}({name})" for name in ports)
    overrides = ",\n".join(f"          .{name}({name})" for name, _ in parameters)
    port_text = re.sub(r"\boutput\s+reg\b", "output wire", port_text)
    lines = [f"module {top}"]
    if parameters:
        lines.append(f"#({parameter_text})")
    lines += [f"({port_text});"]
    if slice_name:
        lines.append("  genvar copy;")
    lines.append("  generate")
    lines.append(f"    if ({match or '1'}) begin : g_layout")
    lines.append(f"      {top}_layout u_layout (\n{connections}\n      );")
    lines.append(f"      initial $display(\"netlist in %m\");")

    # A wider instance of a block whose lanes are independent takes copies of the
    # layout's slice on its lowest lanes and the RTL on the rest. Icarus cannot hold
    # a netlist copy on every lane of a large block, so the copy count is limited.
    if slice_name:
        if slice_name not in layout_params:
            sys.exit(f"the layout of {top} does not set {slice_name}")
        count, cuts = slice_ports(port_fields, parameters, layout_params, slice_name)
        others = " && ".join(f"({name} == ({layout_params.get(name, default)}))"
                             for name, default in parameters if name != slice_name)
        condition = f"{slice_name} % {count} == 0 && {slice_name} / {count} >= {copies}"
        condition += f" && {others}" if others else ""
        sliced = ",\n".join(f"            .{name}({name}[copy*{cuts[name]}+:{cuts[name]}])" if name in cuts
                            else f"            .{name}({name})" for name in ports)
        rest = ",\n".join(f"            .{name}({name}[{slice_name}/{count}*{cuts[name]}-1:{copies * cuts[name]}])"
                          if name in cuts else f"            .{name}({name})" for name in ports)
        rest_overrides = ",\n".join(f"            .{name}({slice_name} - {copies * count})" if name == slice_name
                                    else f"            .{name}({name})" for name, _ in parameters)
        lines.append(f"    end else if ({condition}) begin : g_slice")
        lines.append(f"      for (copy = 0; copy < {copies}; copy = copy + 1) begin : g_copy")
        lines.append(f"        {top}_layout u_layout (\n{sliced}\n        );")
        lines.append("      end")
        lines.append(f"      if ({slice_name} / {count} > {copies}) begin : g_rest")
        lines.append(f"        {top}_rtl #(\n{rest_overrides}\n        ) u_rtl (\n{rest}\n        );")
        lines.append("      end")
        lines.append(f"      initial $display(\"netlist in %m, {copies} of %0d slices\", {slice_name} / {count});")
    lines.append("    end else begin : g_rtl")
    if parameters:
        lines.append(f"      {top}_rtl #(\n{overrides}\n      ) u_rtl (\n{connections}\n      );")
    else:
        lines.append(f"      {top}_rtl u_rtl (\n{connections}\n      );")
    lines += ["    end", "  endgenerate", "endmodule", ""]
    return "\n".join(lines)


def rename(text, old, new):
    renamed, count = re.subn(rf"^(\s*module\s+){re.escape(old)}\b", rf"\g<1>{new}", text, flags=re.M)
    if count != 1:
        sys.exit(f"expected one module {old}, found {count}")
    return renamed


def main():
    if len(sys.argv) < 5:
        sys.exit("usage: netlist_unit.py NETLIST TOP TEST WORK_DIR [--slice=NAME:COPIES] [NAME=VALUE...]")
    netlist, top, test, work = Path(sys.argv[1]), sys.argv[2], sys.argv[3], Path(sys.argv[4])
    slice_name, copies = None, 1
    layout_params = {}
    for item in sys.argv[5:]:
        if item.startswith("--slice="):
            found = re.fullmatch(r"--slice=(\w+):(\d+)", item)
            if not found:
                sys.exit(f"cannot parse {item}, expected --slice=NAME:COPIES")
            slice_name, copies = found.group(1), int(found.group(2))
        else:
            layout_params.update([item.split("=", 1)])
    if not netlist.exists():
        sys.exit(f"{netlist} is missing")
    models = cell_models()

    # a test may run on the testbench of another, with its own plusargs
    bench, plusargs = test, []
    for line in Path("dv/unit/shared_models.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == test and not line.startswith("#"):
            bench, plusargs = fields[1], fields[2:]
    sources, includes = file_list(f"dv/unit/{bench}/files.f")
    macros, _ = file_list("rtl/macros.f")

    # checkers are bound from outside and reach inside the module, so they are left out
    sources = [source for source in sources if not source.startswith("dv/checkers/")]
    defining = [source for source in sources
                if re.search(rf"^\s*module\s+{re.escape(top)}\b", Path(source).read_text(), re.M)]
    if len(defining) != 1:
        sys.exit(f"{top} is defined in {len(defining)} files of the {bench} list")
    work.mkdir(parents=True, exist_ok=True)
    rtl_text = Path(defining[0]).read_text()
    (work / f"{top}_rtl.v").write_text(rename(rtl_text, top, f"{top}_rtl"))
    (work / f"{top}_layout.v").write_text(rename(netlist.read_text(), top, f"{top}_layout"))
    (work / f"{top}_shim.v").write_text(shim(top, rtl_text, layout_params, slice_name, copies))
    standins = [str(work / f"{top}_{kind}.v") for kind in ("rtl", "layout", "shim")]
    sources = [path for source in sources for path in (standins if source == defining[0] else [source])]

    # stimulus, simulation and check as in the unit test
    log = work / "run.log"
    with log.open("w") as out:
        gen = Path(f"dv/unit/{test}/gen.py")
        if gen.exists():
            subprocess.run(["python3", str(gen), str(work)], stdout=out, stderr=subprocess.STDOUT, check=True)
        # the unit testbenches give delays in nanoseconds without a timescale
        options = work / "timescale.cf"
        options.write_text("+timescale+1ns/1ps\n")
        image = work / "netlist_unit.vvp"
        command = (["iverilog", "-g2012", "-c", str(options), "-o", str(image), "-s", f"tb_{bench}", "-Irtl/include"]
                   + [f"-I{path}" for path in includes] + sources + [str(path) for path in models]
                   + macros)
        compiled = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
        if compiled.returncode != 0:
            print(log.read_text()[-2000:], end="")
            sys.exit(f"unit test {test} did not compile with the netlist of {top}")
        run = subprocess.run(["vvp", "-n", str(image), f"+vecdir={work}"] + plusargs,
                             stdout=out, stderr=subprocess.STDOUT, timeout=3600)
        checked = None
        check = Path(f"dv/unit/{test}/check.py")
        if run.returncode == 0 and check.exists():
            checked = subprocess.run(["python3", str(check), str(work)], stdout=out, stderr=subprocess.STDOUT)
    text = log.read_text(errors="replace")
    results = [line for line in text.splitlines() if re.match(r"(PASS|FAIL)", line)]
    instances = len(re.findall(r"^netlist in ", text, re.M))
    print("\n".join(results[-20:]))
    print(f"instances on the netlist {instances}")
    passed = (run.returncode == 0 and (checked is None or checked.returncode == 0) and instances > 0
              and any(line.startswith("PASS") for line in results)
              and not any(line.startswith("FAIL") for line in results))
    print(f"unit test {test} on the netlist of {top}: {'PASS' if passed else 'FAIL'}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
