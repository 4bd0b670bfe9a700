#!/usr/bin/env bash
# build and run one unit test, append its verdict to <out>/results.txt
set -u
name=$1
out=$2/$name
seed=${3:-1}
dir=dv/unit/$name
mkdir -p "$out"
log=$out/run.log
verdict=FAIL
(
  if [ -f "$dir/gen.py" ]; then
    python3 "$dir/gen.py" "$out" || exit 1
  fi
  verilator --binary --timing --assert -j "${VERILATOR_JOBS:-0}" -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique -Irtl/include \
    -f "$dir/files.f" --top-module "tb_$name" -Mdir "$out/obj" -o "tb_$name" \
    -CFLAGS -O1 >"$out/build.log" 2>&1 || { cat "$out/build.log"; exit 1; }
  timeout 900 "$out/obj/tb_$name" +verilator+rand+reset+2 "+verilator+seed+$seed" "+vecdir=$out" || exit 1
  if [ -f "$dir/check.py" ]; then
    python3 "$dir/check.py" "$out" || exit 1
  fi
) >"$log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL\|%Error\|Assertion failed" "$log"; then
  verdict=PASS
fi
echo "$name $verdict" >>"$2/results.txt"
echo "unit $name: $verdict"
[ "$verdict" = PASS ]
