#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CHECKS = [("WC", "max"), ("WC", "min"), ("BC", "max"), ("BC", "min")]
# an allocation that fails under ulimit ends yosys with an uncaught exception
MEMORY_SIGNS = re.compile(r"out of memory|bad_alloc|Cannot allocate memory|uncaught exception")


class MissingSection(Exception):
    pass


def read_status(runs, nickname):
    path = runs / f"{nickname}.status"
    if not path.exists():
        raise MissingSection(f"{path.name} is missing")
    fields = path.read_text().split()
    if len(fields) != 2:
        raise MissingSection(f"{path.name} does not hold an exit code and a time")
    return int(fields[0]), int(fields[1])


def failure_reason(code, seconds, log_text, peak):
    if code == 124:
        return f"stopped at the time limit after {seconds // 60} min"
    if "exceeds SYNTH_MEMORY_MAX_BITS" in log_text:
        return "the flow refused an inferred memory over 4,096 bits"
    if "terminated by signal 9" in log_text:
        return f"killed when the machine ran out of memory, at {peak} GB"
    if code == 137 or MEMORY_SIGNS.search(log_text):
        return f"stopped at the memory limit, at {peak} GB"
    errors = [line.strip() for line in log_text.splitlines() if "ERROR" in line or "Error" in line]
    detail = f": {errors[0][:100]}" if errors else ""
    return f"flow failed with exit code {code}{detail}"


def read_stat(reports, design, own):
    path = reports / "synth_stat.txt"
    if not path.exists():
        raise MissingSection(f"{path} is missing")
    text = path.read_text()

    # top module block, or with kept hierarchy the total over it, except for
    # an own logic run, whose submodules are boxes
    name = design
    if not own and re.search(r"^=== design hierarchy ===$", text, re.M):
        name = "design hierarchy"
    block = re.search(rf"^=== {re.escape(name)} ===$(.*?)(?=^=== |\Z)", text, re.M | re.S)
    if not block:
        raise MissingSection(f"no statistics block for {name} in {path.name}")
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", block.group(1), re.M)
    if not cells:
        raise MissingSection(f"no cell count for {name} in {path.name}")
    area = re.search(rf"Chip area for {'top ' if name != design else ''}module '\\{re.escape(design)}': ([0-9.]+)",
                     block.group(1))
    if not area:
        raise MissingSection(f"no chip area for {name} in {path.name}")
    return int(cells.group(1)), float(area.group(1))


# bound slacks of the clk and pclk crossings, or none where the block has no pclk
def read_crossings(text, name):
    rows = []
    faults = []
    none = False
    for line in text.splitlines():
        if not line.startswith("crossing"):
            continue
        found = re.match(r"crossing (\S+) (clk|pclk) (WC|BC) (-?[0-9.]+) (\d+) (\S+) (\S+)$", line)
        if found:
            rows.append(found.groups()[:3] + (float(found.group(4)), int(found.group(5))) + found.groups()[5:])
        elif line == "crossings none" or re.match(r"crossings boxed (clk|pclk) (clk|pclk) (WC|BC) \S+$", line):
            none = True
        elif re.match(r"crossing (unbounded|unbounded count|hold|missing) (clk|pclk) (clk|pclk) (WC|BC)( \S+)?$", line):
            faults.append(line[len("crossing "):])
        else:
            raise MissingSection(f"cannot parse '{line}' in {name}")
    if none == bool(rows or faults):
        raise MissingSection(f"no crossing section in {name}")
    return rows, faults


def crossing_summary(rows, faults):
    if faults:
        return "crossing " + ", ".join(faults)
    if not rows:
        return None
    worst = min(rows, key=lambda row: row[3])
    return f"worst crossing {worst[0]} into {worst[1]} at {worst[2]} {worst[3]:.1f}"


def read_slack(runs, nickname):
    path = runs / f"{nickname}.slack.log"
    if not path.exists():
        raise MissingSection(f"{path.name} is missing")
    text = path.read_text()
    status = runs / f"{nickname}.slack.status"
    stopped = status.exists() and status.read_text().strip() == "124"
    slacks = {}
    for corner, check in CHECKS:
        found = re.search(rf"^slack \S+ {corner} {check} (-?[0-9.]+)$", text, re.M)
        if not found and stopped:
            raise MissingSection("timing stopped at the time limit")
        if not found:
            raise MissingSection(f"no {corner} {check} slack in {path.name}")
        slacks[(corner, check)] = float(found.group(1))
    raw = re.search(r"^raw slack \S+ WC max (-?[0-9.]+)$", text, re.M)
    slacks["raw"] = float(raw.group(1)) if raw else None
    path = re.search(r"^worst path (\S+) (\S+)$", text, re.M)
    if not path:
        raise MissingSection(f"no worst path in {runs / (nickname + '.slack.log')}")
    slacks["path"] = path.groups()


    slacks["crossings"] = read_crossings(text, f"{nickname}.slack.log")
    return slacks


# modules held as cells of their entries' timing models, as module, model cell and instance count
def read_boxes(work, nickname):
    path = work / "results" / "asap7" / nickname / "base" / "boxes.txt"
    if not path.exists():
        raise MissingSection(f"{path.name} of {nickname} is missing")
    boxes = []
    for line in path.read_text().splitlines():
        found = re.match(r"(\w+) (\w+) (\d+)$", line)
        if not found:
            raise MissingSection(f"cannot parse '{line}' in {path.name} of {nickname}")
        boxes.append((found.group(1), found.group(2), int(found.group(3))))
    if not boxes:
        raise MissingSection(f"no box in {path.name} of {nickname}")
    return boxes


def peak_memory(logs, runs, nickname):
    peaks = [int(kb) for log in sorted(logs.glob("1_*.log"))
             for kb in re.findall(r"Peak memory: (\d+)KB", log.read_text(errors="replace"))]

    # largest resident set of any process of the run, written by time(1)
    measured = runs / f"{nickname}.peak"
    if measured.exists():
        peaks += [int(line) for line in measured.read_text().split("\n") if line.strip().isdigit()]
    return f"{max(peaks) / 1e6:.1f}" if peaks else "-"


def last_match(pattern, text, name):
    found = re.findall(pattern, text, re.M)
    if not found:
        raise MissingSection(f"no {name}")
    return found[-1]


# wall time in seconds and peak resident memory in GB of one flow step
def step_usage(text, name):
    found = re.findall(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", text)
    if not found:
        raise MissingSection(f"no elapsed time in {name}")
    hours, minutes, seconds, peak = found[-1]
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds), int(peak) / 1e6


def layout(work, nickname):
    runs = work / "runs"
    route_log = work / "logs" / "asap7" / nickname / "base" / "5_2_route.log"
    drc_report = work / "reports" / "asap7" / nickname / "base" / "5_route_drc.rpt"
    slack_log = runs / f"{nickname}.pnr.log"
    for path in (route_log, slack_log):
        if not path.exists():
            raise MissingSection(f"{path} is missing")
    route = route_log.read_text(errors="replace")
    slack = slack_log.read_text(errors="replace")

    # every line that names one of these items must parse
    for line in slack.splitlines():
        if re.match(r"(slack|nets routed|parasitics) ", line) and not re.match(
                r"(slack 6_\S+ (WC|BC) (max|min) -?[0-9.]+|nets routed \d+ of \d+|parasitics \w+)$", line):
            raise MissingSection(f"cannot parse '{line}' in {slack_log.name}")
    if last_match(r"^parasitics (\w+)$", slack, "parasitics line") != "extracted":
        raise MissingSection("the slacks are not from extracted parasitics")
    slacks = {key: float(last_match(rf"^slack 6_\S+ {key[0]} {key[1]} (-?[0-9.]+)$", slack,
                                    f"{key[0]} {key[1]} slack")) for key in CHECKS}
    routed, nets = map(int, last_match(r"^nets routed (\d+) of (\d+)$", slack, "routed net count"))

    violations = int(last_match(r"Number of violations = (\d+)\.", route, "router violation count"))
    listed = 0
    if drc_report.exists():
        listed = len(re.findall(r"^\s*violation type:", drc_report.read_text(errors="replace"), re.M))
    if listed != violations:
        raise MissingSection(f"{drc_report.name} lists {listed} violations, the router log {violations}")
    antenna_nets = int(last_match(r"Found (\d+) net violations", route, "antenna net count"))
    antenna_pins = int(last_match(r"Found (\d+) pin violations", route, "antenna pin count"))
    area, utilization = last_match(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$", route,
                                   "design area")

    route_seconds, route_peak = step_usage(route, route_log.name)
    logs = sorted(route_log.parent.glob("[1-6]_*.log"))
    usage = [step_usage(log.read_text(errors="replace"), log.name) for log in logs
             if "Elapsed time" in log.read_text(errors="replace")]
    flow_seconds = sum(seconds for seconds, _ in usage)
    flow_peak = max(peak for _, peak in usage)

    rows = [("nets routed", f"{routed} of {nets}"),
            ("router DRC violations", str(violations)),
            ("antenna violations", f"{antenna_nets} nets, {antenna_pins} pins"),
            ("design area um2", area),
            ("utilization %", utilization),
            ("detailed route", f"{route_seconds / 60:.0f} min, peak {route_peak:.1f} GB"),
            ("flow steps", f"{flow_seconds / 60:.0f} min in all, peak {flow_peak:.1f} GB")]
    rows += [(f"{check} slack {corner} ps", f"{slacks[(corner, check)]:.1f}") for corner, check in CHECKS]
    crossing_rows, crossing_faults = read_crossings(slack, slack_log.name)
    rows += [(f"crossing {instance} into {clock} {corner} ps", f"{value:.1f} over {count} endpoints, {end}")
             for instance, clock, corner, value, count, _, end in crossing_rows]
    rows += [("crossing fault", fault) for fault in crossing_faults]
    ok = (routed == nets and violations == 0 and antenna_nets == 0 and antenna_pins == 0
          and all(value >= 0 for value in slacks.values()) and not crossing_faults
          and all(row[3] >= 0 and row[0] != "outside" for row in crossing_rows))
    return rows, ok


# checks of the routed netlist that make pnr records per block, as name and exit code
def read_checks(runs, nickname, test):
    path = runs / f"{nickname}.checks"
    if not path.exists():
        raise MissingSection(f"{path.name} is missing")
    codes = {}
    for line in path.read_text().splitlines():
        found = re.match(r"(flow|reset_x|netlist_unit) (\d+)$", line)
        if not found:
            raise MissingSection(f"cannot parse '{line}' in {path.name}")
        codes[found.group(1)] = int(found.group(2))
    needed = ["reset_x"] + (["netlist_unit"] if test != "-" else [])
    missing = [name for name in needed if name not in codes]
    if missing:
        raise MissingSection(f"no {missing[0]} result in {path.name}")
    rows = [("reset from X", "pass" if codes["reset_x"] == 0 else "fail")]
    rows.append(("unit test on the netlist",
                 "none" if test == "-" else f"{test} {'pass' if codes['netlist_unit'] == 0 else 'fail'}"))
    return rows, all(code == 0 for name, code in codes.items() if name != "flow")


# Every unit instance of kb_rx needs a block of its own unit, and every module
# of the design a block that synthesized it rather than held it as a box.
def coverage(work, table, nicknames):
    faults = []
    units = set()
    for number, line in enumerate(Path(table).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 5:
            faults.append(f"cannot parse line {number} of {table}")
            continue
        units.add(fields[0])
    top = Path("rtl/top/kb_rx.v").read_text()
    instances = re.findall(r"^\s*(kb_\w+)\s*(?:#\s*\((?:[^;]*?)\))?\s*(u_\w+)\s*\(", top, re.M | re.S)
    if not instances:
        faults.append("no unit instance found in kb_rx")
    faults += [f"no block of {module} for {instance}" for module, instance in instances if module not in units]

    # the macro models are replaced by the flow, and kb_rx holds only the connections of its units
    replaced = re.compile(r"^(fakeregfile_\w+|kb_ram_1r1w_model|kb_rx)$")
    modules = {Path(line.strip()).stem for line in Path("rtl/kb_rx.f").read_text().splitlines()
               if line.strip().endswith(".v")}
    synthesized = set()
    for nickname in nicknames:
        path = work / "runs" / f"{nickname}.modules"
        if not path.exists():
            faults.append(f"{path.name} is missing")
            continue
        synthesized |= set(path.read_text().split())
    faults += [f"{module} is synthesized in no block" for module in sorted(modules - synthesized)
               if not replaced.match(module)]
    return faults


def layout_main(arguments):
    work = Path(arguments[0])
    table = None
    if arguments[1:2] == ["--table"]:
        table = arguments[2]
    rows_file = work / "runs" / "pnr.rows"
    if not rows_file.exists():
        sys.exit(f"{rows_file} is missing")
    blocks = [line.split("|") for line in rows_file.read_text().splitlines()]
    problems = 0
    text = ""
    for fields in blocks:
        if len(fields) != 6:
            text += f"cannot parse '{'|'.join(fields)}' in {rows_file.name}\n"
            problems += 1
            continue
        nickname, test = fields[1], fields[5]
        try:
            rows, ok = layout(work, nickname)
            checks, passed = read_checks(work / "runs", nickname, test)
            rows += checks
            ok = ok and passed
        except MissingSection as missing:
            rows, ok = [("report incomplete", str(missing))], False
        problems += not ok
        width = max(len(name) for name, _ in rows)
        text += f"{nickname}: {'met' if ok else 'not met'}\n"
        text += "".join(f"  {name.ljust(width)}  {value}\n" for name, value in rows)
    if table:
        faults = coverage(work, table, [fields[1] for fields in blocks if len(fields) == 6])
        text += "".join(f"coverage: {fault}\n" for fault in faults)
        problems += len(faults)
    print(text, end="")
    (work / "runs" / "layout.txt").write_text(text)
    sys.exit(1 if problems else 0)


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "--layout":
        layout_main(sys.argv[2:])
    arguments = sys.argv[1:]
    top = None
    if arguments[:1] == ["--top"]:
        top, arguments = arguments[1], arguments[2:]
    if len(arguments) < 2:
        sys.exit("usage: synth_report.py [--top DESIGN] WORK_HOME DESIGN=NICKNAME... | --layout WORK_HOME [--table TABLE]")
    work = Path(arguments[0])
    runs = work / "runs"
    header = ("run", "cells", "area um2", "setup WC", "hold WC", "setup BC", "hold BC",
              "raw setup WC", "crossing WC", "crossing BC", "seconds", "peak GB",
              "result", "worst path")
    rows = []
    problems = 0

    for run in arguments[1:]:
        design, nickname = run.split("=")
        reports = work / "reports" / "asap7" / nickname / "base"
        logs = work / "logs" / "asap7" / nickname / "base"
        try:
            code, seconds = read_status(runs, nickname)
            log_path = runs / f"{nickname}.synth.log"
            log_text = log_path.read_text(errors="replace") if log_path.exists() else ""
            measured = runs / f"{nickname}.peak"
            if measured.exists():
                log_text += measured.read_text(errors="replace")
            if code != 0:
                # the time limit kills the mapper before time(1) can reap it, so its peak is unknown
                peak = "-" if code == 124 else peak_memory(logs, runs, nickname)
                reason = failure_reason(code, seconds, log_text, peak)
                rows.append((nickname,) + ("-",) * 9 + (str(seconds), peak, "not finished, " + reason, "-"))
                problems += 1
                continue
            cells, area = read_stat(reports, design, nickname.endswith("_own"))
            slacks = read_slack(runs, nickname)
            boxes = read_boxes(work, nickname) if nickname.endswith("_own") else []
        except MissingSection as missing:
            rows.append((nickname,) + ("-",) * 11 + (f"report incomplete, {missing}", "-"))
            problems += 1
            continue

        crossing_rows, crossing_faults = slacks["crossings"]
        negative = (any(slacks[key] < 0 for key in CHECKS)
                    or any(row[3] < 0 for row in crossing_rows))
        unbounded = bool(crossing_faults) or any(row[0] == "outside" for row in crossing_rows)
        problems += negative or unbounded
        optional = tuple("-" if slacks[key] is None else f"{slacks[key]:.1f}"
                         for key in ("raw",))
        optional += tuple(min((f"{row[3]:.1f}" for row in crossing_rows if row[2] == corner), key=float,
                              default="-") for corner in ("WC", "BC"))
        summary = crossing_summary(crossing_rows, crossing_faults)
        rows.append((nickname, str(cells), f"{area:.1f}")
                    + tuple(f"{slacks[key]:.1f}" for key in CHECKS)
                    + optional
                    + (str(seconds), peak_memory(logs, runs, nickname),
                       ("negative slack" if negative else "crossing not bounded" if unbounded else "met")
                       + ("" if summary is None else f", {summary}")
                       + "".join(f", {count} x {cell}" for _, cell, count in boxes),
                       " to ".join(slacks["path"])))

    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    if top and top not in [run.split("=")[0] for run in arguments[1:]]:
        lines.append(f"no entry of {top}")
        problems += 1

    # with the table, every module that an entry lists must have been boxed in it
    if top:
        for fields in (line.split("|") for line in (runs / "synth.rows").read_text().splitlines()):
            path = work / "results" / "asap7" / fields[1] / "base" / "boxes.txt"
            listed = set(fields[2].split(",")) - {"-"}
            found = {line.split()[0] for line in path.read_text().splitlines()} if path.exists() else set()
            lines += [f"{fields[1]}: {module} is not boxed" for module in sorted(listed - found)]
            problems += len(listed - found)
    table = "\n".join(lines) + "\n"
    print(table, end="")
    (runs / "summary.txt").write_text(table)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
