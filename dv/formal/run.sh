#!/usr/bin/env bash
# Run every proof of jobs.txt in parallel. Anything but a pass fails, except a
# counterexample of a proof listed in dv/known_failures.txt.
set -u
out=${1:-build/formal}
jobs=${FORMAL_JOBS:-4}
limit=${FORMAL_TIMEOUT:-600}
here=$(cd "$(dirname "$0")" && pwd)
known=$here/../known_failures.txt
for tool in sby yosys-smtbmc yosys-abc yices-smt2 bitwuzla; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out/results.txt"

run_one() {
  local file=$1 task=$2 dir=$3
  local name=${file%.sby}_$task start=$SECONDS status
  cd "$dir" || exit 1
  timeout "$limit" sby -f -d "$out/$name" "$file" "$task" >"$out/$name.log" 2>&1
  status=$(cut -d' ' -f1 "$out/$name/status" 2>/dev/null)
  [ -n "$status" ] || status=ERROR
  echo "$name $status $((SECONDS - start))" >>"$out/results.txt"
}
export -f run_one
export out limit

export TMPDIR=/tmp
start=$SECONDS
grep -v '^#' "$here/jobs.txt" | grep . |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "'"$here"'"'

fail=0
while read -r file task; do
  name=${file%.sby}_$task
  line=$(grep "^$name " "$out/results.txt" 2>/dev/null)
  [ -n "$line" ] || line="$name ERROR 0"
  set -- $line
  note=""
  if [ "$2" != PASS ]; then
    if [ "$2" = FAIL ] && sed 's/#.*//' "$known" | grep -qx "$1"; then
      note="known failure"
    else
      fail=1
    fi
  fi
  printf "%-24s %-6s %5ss  %s\n" "$1" "$2" "$3" "$note"
done < <(grep -v '^#' "$here/jobs.txt" | grep .)
echo "formal: $([ $fail -eq 0 ] && echo PASS || echo FAIL) in $((SECONDS - start)) s"
exit $fail
