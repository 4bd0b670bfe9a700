#!/usr/bin/env bash
# draws mutant lines once with shuf and appends rows to dv/mutants/mutants.tsv
# usage: draw.sh COUNT SEEDWORD [FOLDER]
# FOLDER (rtl/units/cd, for example) draws from that folder alone
set -eu
count=$1
seed=$2
folders=${3:-rtl/units rtl/common}
table=dv/mutants/mutants.tsv
work=$(mktemp -d)

seeded() { openssl enc -aes-256-ctr -pass "pass:$1" -nosalt </dev/zero 2>/dev/null; }

# candidate lines: assignments and conditions in unit and common rtl
grep -n -E '(<=|==|!=|&&|\|\||[^<>=!]=[^=]| \+ | - |1.b[01]|~|!)' \
  $(find $folders -name '*.v' | sort) |
  grep -v -E '^\S+:[0-9]+:\s*(//|input|output|localparam|parameter|wire|reg|integer|genvar|`|module|\.)' |
  grep -v -E '^\S+:[0-9]+:.*\bfor\s*\(' | python3 dv/mutants/operate.py --filter >"$work/all"

grep -E '(state|valid|count|cnt|lock|enable|_en\b|_en[_ )]|busy|req|ack|toggle|flag|done|timeout|sof|epoch|tag|seq_|hit|miss|pend|sel)' \
  "$work/all" >"$work/control" || true
grep -v -F -x -f "$work/control" "$work/all" >"$work/data" || true

half=$((count / 2))
{
  shuf -n "$half" --random-source=<(seeded "$seed-control") "$work/control" | sed 's/^/control\t/'
  shuf -n "$((count - half))" --random-source=<(seeded "$seed-data") "$work/data" | sed 's/^/data\t/'
} >"$work/drawn"

next=$(($(grep -c -v '^#' "$table" 2>/dev/null || echo 0) + 1))
[ -f "$table" ] || printf '# id\tkind\tfile\tline\told\tnew\ttest\n' >"$table"
python3 dv/mutants/operate.py "$work/drawn" "$next" >>"$table"
rm -rf "$work"
