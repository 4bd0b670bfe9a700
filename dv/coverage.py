import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

UNITS = ["cd", "cpr", "ctl", "dm", "ea", "eq", "fft", "fr", "fs", "ic", "tr", "common", "top"]
TARGET = 90.0
CLASSES = {"unreachable", "other-build", "test"}
EXCLUDED = {"unreachable", "other-build"}
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--unit-dir", required=True)
    parser.add_argument("--unit-tests", required=True, help="names of the unit tests, space separated")
    parser.add_argument("--unit-off", required=True, help="unit tests built without coverage")
    parser.add_argument("--top-dir", required=True)
    parser.add_argument("--top-tests", required=True, help="names of the top-level tests, space separated")
    parser.add_argument("--reasons", required=True)
    parser.add_argument("--bins", required=True)
    parser.add_argument("--macros", required=True)
    parser.add_argument("--known", required=True, help="known failures, a unit under target as coverage_<unit>")
    return parser.parse_args()


def unit_of(path):
    parts = path.split("/")
    if len(parts) >= 3 and parts[0] == "rtl" and parts[1] == "units":
        return parts[2]
    if len(parts) >= 2 and parts[0] == "rtl" and parts[1] in ("common", "top"):
        return parts[1]
    return None


def expand_lines(text):
    lines = []
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.extend(range(int(first), int(last) + 1))
        elif part:
            lines.append(int(part))
    return lines


def read_points(path, root):
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for row in handle:
            match = pattern.match(row.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            name = fields.get("f", "")
            if name.startswith(root + "/"):
                name = name[len(root) + 1:]
            fields["f"] = os.path.normpath(name) if name else name
            yield fields, int(match.group(2))


def read_reasons(path):
    reasons = []
    with open(path) as handle:
        for number, row in enumerate(handle, 1):
            row = row.strip()
            if not row or row.startswith("#"):
                continue
            fields = row.split(None, 2)
            if len(fields) < 3 or fields[1] not in CLASSES or ":" not in fields[0]:
                sys.exit(f"FAIL {path}:{number}: expected <file>:<lines> <class> <reason>")
            name, span = fields[0].rsplit(":", 1)
            first, _, last = span.partition("-")
            reasons.append([name, int(first), int(last or first), fields[1], fields[2], 0])
    return reasons


def find_reason(reasons, name, line):
    for reason in reasons:
        if reason[0] == name and reason[1] <= line <= reason[2]:
            reason[5] += 1
            return reason
    return None


def read_bins(path):
    plan = {}
    with open(path) as handle:
        for row in handle:
            row = row.strip()
            if row and not row.startswith("#"):
                fields = row.split(None, 1)
                plan[fields[0]] = fields[1] if len(fields) > 1 else ""
    return plan


def main():
    args = parse_args()
    root = os.getcwd()
    os.makedirs(args.out, exist_ok=True)
    failures = []
    with open(args.known) as handle:
        known = {row.split("#")[0].strip() for row in handle} - {""}

    # every test of make test must have left its data
    inputs = []
    skipped = set()
    with open(args.unit_off) as handle:
        for row in handle:
            if row.strip() and not row.startswith("#"):
                skipped.add(row.split()[0])
    for name in args.unit_tests.split():
        if name in skipped:
            print(f"unit test {name} is built without coverage (listed in {args.unit_off})")
            continue
        path = os.path.join(args.unit_dir, name, "coverage.dat")
        if os.path.isfile(path):
            inputs.append(path)
        else:
            failures.append(f"missing coverage data of unit test {name} ({path})")
    top_inputs = {}
    for name in args.top_tests.split():
        path = os.path.join(args.top_dir, name + ".dat")
        if os.path.isfile(path):
            top_inputs[name] = sorted(p for p in os.listdir(args.top_dir)
                                      if p == name + ".dat" or p.startswith(name + ".dat."))
            inputs.extend(os.path.join(args.top_dir, p) for p in top_inputs[name])
        else:
            failures.append(f"missing coverage data of top-level test {name} ({path})")
    ci_names = set(args.top_tests.split())
    extra_runs = defaultdict(list)
    if os.path.isdir(args.top_dir):
        for entry in sorted(os.listdir(args.top_dir)):
            name = entry.split(".dat")[0]
            if entry.endswith(".dat") or ".dat." in entry:
                if name not in ci_names:
                    extra_runs[name].append(os.path.join(args.top_dir, entry))
    if not inputs:
        print("FAIL coverage: no coverage data")
        return 1

    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True,
                   stdout=subprocess.DEVNULL)
    annotated = os.path.join(args.out, "annotated")
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)

    # code points of the RTL, summed over instances
    macros = set()
    with open(args.macros) as handle:
        for row in handle:
            row = row.strip()
            if row.endswith(".v"):
                macros.add(os.path.normpath(row))
    lines = defaultdict(int)
    branches = defaultdict(int)
    bins = {}
    for fields, count in read_points(merged, root):
        kind = fields.get("t")
        if kind == "covergroup":
            bins[fields.get("h", "")] = bins.get(fields.get("h", ""), 0) + count
            continue
        name = fields["f"]
        if kind not in ("line", "branch") or unit_of(name) is None or name in macros:
            continue
        line = int(fields.get("l", "0"))
        where = fields.get("o", "")
        if kind == "line":
            for covered in expand_lines(fields.get("S", str(line))):
                lines[(name, covered)] += count
        if kind == "branch" or where in BRANCH_KINDS:
            branches[(name, line, fields.get("n", ""), where)] += count

    reasons = read_reasons(args.reasons)
    table = {unit: {"lines": [0, 0, 0], "branches": [0, 0, 0]} for unit in UNITS}
    missed = []
    unlisted = 0
    for metric, points in (("lines", lines), ("branches", branches)):
        for key, count in sorted(points.items()):
            name, line = key[0], key[1]
            figures = table[unit_of(name)][metric]
            if count:
                figures[0] += 1
                figures[1] += 1
                continue
            reason = find_reason(reasons, name, line)
            label = metric[:-1] if metric == "lines" else f"branch {key[3]} col {key[2]}"
            if reason is None:
                unlisted += 1
                missed.append(f"{name}:{line} {label} NO REASON")
                figures[1] += 1
            elif reason[3] in EXCLUDED:
                figures[2] += 1
                missed.append(f"{name}:{line} {label} {reason[3]}: {reason[4]}")
            else:
                figures[1] += 1
                missed.append(f"{name}:{line} {label} {reason[3]}: {reason[4]}")

    report = []
    report.append("Code coverage (lines and branches hit over total, excluded points not counted)")
    report.append(f"{'unit':8} {'lines':>16} {'%':>6} {'branches':>16} {'%':>6} {'excluded':>9}  verdict")
    for unit in UNITS:
        row = table[unit]
        hit_l, all_l, ex_l = row["lines"]
        hit_b, all_b, ex_b = row["branches"]
        if all_l + all_b + ex_l + ex_b == 0:
            if unit != "top":
                failures.append(f"no coverage points for unit {unit}")
            continue
        pct_l = 100.0 * hit_l / all_l if all_l else 100.0
        pct_b = 100.0 * hit_b / all_b if all_b else 100.0
        verdict = "PASS" if pct_l >= TARGET and pct_b >= TARGET else "FAIL"
        if verdict == "FAIL" and f"coverage_{unit}" in known:
            verdict = "FAIL (known failure)"
        elif verdict == "FAIL":
            failures.append(f"unit {unit} under {TARGET:.0f} %")
        report.append(f"{unit:8} {hit_l:>7}/{all_l:<8} {pct_l:6.1f} {hit_b:>7}/{all_b:<8} {pct_b:6.1f} "
                      f"{ex_l + ex_b:>9}  {verdict}")
    if unlisted:
        failures.append(f"{unlisted} uncovered lines or branches without a reason")
    for reason in reasons:
        if reason[5] == 0:
            report.append(f"note: reason for {reason[0]}:{reason[1]}-{reason[2]} matches no uncovered point")

    # functional bins, from the default tests and from any other top-level run found
    plan = read_bins(args.bins)
    extra_bins = defaultdict(set)
    for name, paths in extra_runs.items():
        for path in paths:
            for fields, count in read_points(path, root):
                if fields.get("t") == "covergroup" and count:
                    extra_bins[fields.get("h", "")].add(name)
    report.append("")
    report.append("Functional coverage (bins of dv/checkers/kb_rx_cov.sv, hits in the make test runs)")
    names = sorted(set(bins) | set(plan))
    hit_count = 0
    for name in names:
        count = bins.get(name, 0)
        if name not in bins:
            failures.append(f"bin {name} of the bin plan is not in the coverage data")
        if count:
            hit_count += 1
            report.append(f"{name:44} {count:>10}  hit")
        elif extra_bins.get(name):
            report.append(f"{name:44} {0:>10}  not hit in CI, hit by {', '.join(sorted(extra_bins[name]))}")
        elif plan.get(name):
            report.append(f"{name:44} {0:>10}  not hit in CI, {plan[name]}")
        else:
            report.append(f"{name:44} {0:>10}  not hit, NO TEST NAMED")
            failures.append(f"bin {name} not hit and no test named for it")
    report.append(f"{hit_count} of {len(names)} bins hit in the make test runs")

    report.append("")
    report.append("Uncovered points")
    report.extend(missed)
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    summary = report[:report.index("Uncovered points")]
    print("\n".join(summary))
    print(f"uncovered points: {len(missed)} (listed in {os.path.join(args.out, 'report.txt')}, "
          f"annotated sources in {annotated})")
    for failure in failures:
        print(f"FAIL coverage: {failure}")
    print("coverage: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
