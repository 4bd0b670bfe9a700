#!/usr/bin/env bash
# applies each mutant of the table to a copy of the tree and runs its test
# MUTANT_ROWS="M31 M32" runs those rows alone
set -u
table=dv/mutants/mutants.tsv
out=${1:-build/mutants}
# each test compile gets two jobs, since several mutants build at once
export VERILATOR_JOBS=${VERILATOR_JOBS:-2}
mkdir -p "$out"
: >"$out/results.txt"

run_one() {
  id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 out=$7
  copy=$out/$id
  start=$SECONDS
  rm -rf "$copy"
  mkdir -p "$copy"
  # regmap compares the register header in sw/
  cp -r rtl dv sw Makefile "$copy"/
  if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new"; then
    echo "$id NOT_APPLIED" >>"$out/results.txt"
    return
  fi
  # a build error or a wall-clock timeout is no kill
  verdict="SURVIVED $test"
  for one in ${test//,/ }; do
    (cd "$copy" && bash dv/run_unit.sh "$one" build/unit 1 >/dev/null 2>&1)
    case $? in
      0) continue ;;
      2) verdict="NOT_BUILT $one" ;;
      3) verdict="TIMED_OUT $one" ;;
      *) verdict="KILLED $one" ;;
    esac
    break
  done
  echo "$id $verdict $((SECONDS - start)) s" >>"$out/results.txt"
  rm -rf "$copy"
}
export -f run_one

grep -v '^#' "$table" | while IFS=$'\t' read -r id kind file line old new test; do
  if [ -n "${MUTANT_ROWS:-}" ] && [[ " $MUTANT_ROWS " != *" $id "* ]]; then
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "$out"
done | xargs -0 -n 7 -P "${MUTANT_JOBS:-$(nproc)}" bash -c 'run_one "$@"' _

sort "$out/results.txt"
python3 dv/mutants/verdict.py "$table" "$out/results.txt" ${MUTANT_ROWS:-}
