#!/usr/bin/env bash
# proves a mutant equivalent to the unmutated module with a yosys miter
# usage: prove.sh <id> [out] [-G<name>=<value> ...]
#        prove.sh all [out] reruns every row that dispositions.txt lists as equivalent
set -eu
id=$1

if [ "$id" = all ]; then
  failed=0
  for one in $(awk '$2 == "equivalent" {print $1}' dv/mutants/dispositions.txt); do
    bash "$0" "$one" "${2:-build/mutants/prove}" || failed=1
  done
  exit $failed
fi

out=${2:-build/mutants/prove}/$id
shift $(($# > 1 ? 2 : 1))
params="$*"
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

# Every other module is the same in both designs and enters as a black box,
# so only the mutated module is compared.
boxes=$(sed -n 's/^module \([a-z_0-9]*\).*/\1/p' $files | grep -vx "$module" |
  sed 's/^/--blackboxed-module /' | tr '\n' ' ')

# Both designs are read once, flattened and stashed.
read_both="
  read_slang --std 1364-2005 -Irtl/include --top $module $params $boxes $files
  prep -flatten -top $module
  rename $module gold
  design -stash gold
  read_slang --std 1364-2005 -Irtl/include --top $module $params $boxes $gate_files
  prep -flatten -top $module
  rename $module gate
  design -stash gate
  design -copy-from gold -as gold gold
  design -copy-from gate -as gate gate
  async2sync
"

# First the two designs go into one miter, and opt merges every cell and
# register that they share. SAT then proves that the outputs agree for any
# input and any value of the registers left. A register or black box that is
# not merged takes free values, so this can miss an equivalence but cannot
# prove a false one. It misses wherever a register feeds back on itself.
start=$SECONDS
yosys -q -l "$out/miter.log" -p "
  $read_both
  memory_map
  miter -equiv -flatten -make_assert gold gate miter
  hierarchy -top miter
  opt -full
  dffunmap
  sat -verify -prove-asserts -seq 1 -ignore_unknown_cells
" >/dev/null 2>&1 || true
if grep -q "SAT proof finished - no model found: SUCCESS" "$out/miter.log"; then
  echo "$id EQUIVALENT $module $params by miter in $((SECONDS - start)) s"
  exit 0
fi

# eqy cuts a unit of this size into one partition per register bit (18,396
# for kb_fr) and runs each in its own process, which takes hours. The same
# matching of registers by name is done here in one process: equiv_simple
# proves each matched signal by SAT from its cone and equiv_induct proves the
# remainder by induction over the registers. It spends about a fifth of a
# second on each bit, which is too slow for the wide pipelines.
start=$SECONDS
yosys -q -l "$out/equiv.log" -p "
  $read_both
  equiv_make gold gate equiv
  hierarchy -top equiv
  equiv_struct
  equiv_simple
  equiv_induct
  equiv_status -assert
" >/dev/null 2>&1 || true
if grep -q "Equivalence successfully proven" "$out/equiv.log"; then
  echo "$id EQUIVALENT $module $params by matched registers in $((SECONDS - start)) s"
else
  echo "$id NOT_PROVED $module $params"
  exit 1
fi
