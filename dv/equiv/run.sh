#!/usr/bin/env bash
# proves one refactored module equivalent to its version before the refactor
# usage: run.sh <proof> <lanes> [out], where the proof is a row of folds.txt and names its .eqy file
set -u
module=$1
lanes=$2
out=${3:-build/equiv}/$module-$lanes
limit=${EQUIV_TIMEOUT:-15m}
memory_kb=${EQUIV_MEMORY_KB:-6000000}
read -r _ file commit < <(grep "^$module " dv/equiv/folds.txt)
if [ -z "${commit:-}" ]; then
  echo "equiv $module $lanes: FAIL, no row in dv/equiv/folds.txt"
  exit 1
fi
log2=0
while [ $((1 << log2)) -lt "$lanes" ]; do log2=$((log2 + 1)); done

# gate is the tree as it stands, gold the same tree with the module as it was before the refactor
rm -rf "$out"
mkdir -p "$out/gold" "$out/gate"
cp -r rtl "$out/gate/rtl"
cp -r rtl "$out/gold/rtl"
mkdir -p "$out/box"
cp dv/equiv/*.v "$out/box/"
# a row may name several files, separated by commas, that the refactor changed together
for one in ${file//,/ }; do
  if ! git show "$commit^:$one" >"$out/gold/$one"; then
    echo "equiv $module $lanes: FAIL, $one not found before $commit"
    exit 1
  fi
done
sed "s/@LANES@/$lanes/g; s/@LOG2_LANES@/$log2/g" "dv/equiv/$module.eqy" >"$out/$module.eqy"

start=$SECONDS
(
  cd "$out" || exit 1
  ulimit -v "$memory_kb"
  TMPDIR=/tmp timeout "$limit" eqy -f -j "${EQUIV_JOBS:-2}" "$module.eqy"
) >"$out/eqy.log" 2>&1
rc=$?
seconds=$((SECONDS - start))
partitions=$(grep -c "Successfully proved equivalence of partition" "$out/eqy.log")
if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$out/eqy.log"; then
  echo "equiv $module $lanes: PASS, $partitions partitions in $seconds s"
  exit 0
fi
if [ $rc -eq 124 ]; then
  echo "equiv $module $lanes: FAIL, not finished in $limit"
else
  echo "equiv $module $lanes: FAIL after $seconds s, see $out/eqy.log"
fi
exit 1
