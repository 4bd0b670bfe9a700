import sys

table, results = sys.argv[1], sys.argv[2]
rows = [line.split("\t")[0] for line in open(table) if line.strip() and not line.startswith("#")]
chosen = sys.argv[3:]
if chosen:
    rows = [ident for ident in rows if ident in chosen]
verdicts = {}
for line in open(results):
    fields = line.split()
    if fields:
        verdicts[fields[0]] = fields[1:]

dispositions = {}
for line in open("dv/mutants/dispositions.txt"):
    line = line.strip()
    if line and not line.startswith("#"):
        ident, kind, reason = line.split(None, 2)
        dispositions[ident] = (kind, reason)

problems = []
counts = {}
for ident in rows:
    verdict = verdicts.get(ident, ["NO_RESULT"])[0]
    counts[verdict] = counts.get(verdict, 0) + 1
    if verdict == "KILLED":
        continue
    kind = dispositions.get(ident, ("none", ""))[0]
    if verdict == "SURVIVED" and kind in ("equivalent", "waived", "open"):
        print(f"{ident} survived, {kind}: {dispositions[ident][1]}")
        continue
    problems.append(f"{ident} {verdict}")

waived = sum(1 for kind, _ in dispositions.values() if kind == "waived")
if waived > 2:
    problems.append(f"{waived} waivers, at most 2 are allowed")

for problem in problems:
    print(f"mutant problem: {problem}")
summary = ", ".join(f"{count} {verdict.lower()}" for verdict, count in sorted(counts.items()))
print(f"mutants: {len(rows)} rows, {summary}")
sys.exit(1 if problems else 0)
