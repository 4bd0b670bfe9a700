"""Apply one mutant row to a file, or with --check test that every row of the table still applies."""
import sys

if sys.argv[1] == "--check":
    stale = []
    for row in open(sys.argv[2]):
        if row.startswith("#") or not row.strip():
            continue
        mid, _kind, path, line, old = row.rstrip("\n").split("\t")[:5]
        if old not in open(path).read().split("\n")[int(line) - 1]:
            stale.append(f"{mid}: line {line} of {path} no longer holds the drawn text")
    print("\n".join(stale) or "mutant rows: every row applies")
    sys.exit(1 if stale else 0)

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if old not in lines[line - 1]:
    sys.exit(f"line {line} of {path} no longer holds the drawn text")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
