import sys

known = set()
with open(sys.argv[-1]) as handle:
    for line in handle:
        line = line.split("#", 1)[0].strip()
        if line:
            known.add(line)

passed, failed, expected = [], [], []
for path in sys.argv[1:-1]:
    try:
        rows = open(path).read().split("\n")
    except OSError:
        print(f"missing results file {path}")
        failed.append(path)
        continue
    for row in rows:
        fields = row.split()
        if len(fields) < 2:
            continue
        name, verdict = fields[0], fields[1]
        if verdict == "PASS":
            passed.append(name)
        elif name in known:
            expected.append(name)
        else:
            failed.append(name)

for name in expected:
    print(f"known failure: {name} (listed in doc/known_issues.rst)")
for name in failed:
    print(f"FAILED: {name}")
print(f"known failures: {len(expected)}")
print(f"{len(passed)} passed, {len(failed)} failed")
sys.exit(1 if failed else 0)
