#!/usr/bin/env bash
# proves a mutant equivalent to the original module with eqy, at the small build
set -eu
id=$1
out=${2:-build/mutants/eqy}/$id
row=$(grep -P "^$id\t" dv/mutants/mutants.tsv)
IFS=$'\t' read -r _ _ file line old new _ <<<"$row"
module=$(basename "$file" .v)
rm -rf "$out"
mkdir -p "$out/gate"
cp -r rtl "$out/gate/"
python3 dv/mutants/apply.py "$out/gate/$file" "$line" "$old" "$new"
# the mutated unit's folder and the common blocks
files=$(ls rtl/common/*.v "$(dirname "$file")"/*.v | grep -v '_model\.v$' | tr '\n' ' ')
gate_files=$(for f in $files; do printf '%s ' "$out/gate/$f"; done)
cat >"$out/$id.eqy" <<EOT
[gold]
read_slang --std 1364-2005 -Irtl/include --top $module $files
prep -top $module

[gate]
read_slang --std 1364-2005 -Irtl/include --top $module $gate_files
prep -top $module

[strategy sby]
use sby
depth 10
engine smtbmc yices
EOT
eqy -f "$out/$id.eqy" -d "$out/work" >"$out/eqy.log" 2>&1 || true
if grep -q "Successfully proved designs equivalent" "$out/eqy.log"; then
  echo "$id EQUIVALENT"
else
  echo "$id NOT_PROVED"
  exit 1
fi
