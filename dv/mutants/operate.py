import re
import sys

# fixed operator list, tried in order; the first one that applies is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", ">="),
    (r">=", "<"),
    (r"(?<![<>=!])>(?![>=])", "<="),
    (r"<=\s*1'b1", "<= 1'b0"),
    (r"<=\s*1'b0", "<= 1'b1"),
    (r" \+ 1'b1", ""),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
]

TEST_OF_DIR = {}
with open("dv/mutants/tests.txt") as handle:
    for row in handle:
        row = row.split("#", 1)[0].split()
        if len(row) == 2:
            TEST_OF_DIR[row[0]] = row[1]


def test_for(path):
    best = ""
    for prefix, test in TEST_OF_DIR.items():
        if path.startswith(prefix) and len(prefix) > len(best):
            best = prefix
    return TEST_OF_DIR.get(best, "none")


def applicable(body):
    return any(re.search(pattern, body) for pattern, _ in OPERATORS)


if sys.argv[1] == "--filter":
    for row in sys.stdin:
        if applicable(row.split(":", 2)[2].split("//", 1)[0]):
            sys.stdout.write(row)
    sys.exit(0)

number = int(sys.argv[2])
for row in open(sys.argv[1]):
    kind, rest = row.rstrip("\n").split("\t", 1)
    path, line, text = rest.split(":", 2)
    body = text.split("//", 1)[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, body)
        if match:
            new = body[: match.start()] + replacement + body[match.end():]
            print(f"M{number:02d}\t{kind}\t{path}\t{line}\t{body.strip()}\t{new.strip()}\t{test_for(path)}")
            number += 1
            break
