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

# Under make -j the C++ compile joins the caller's job slots, so parallel
# tests share the cores instead of each starting its own full-width build.
if [[ " ${MAKEFLAGS:-} " == *jobserver* ]]; then
  build_jobs=()
else
  build_jobs=(-j "${VERILATOR_JOBS:-$(nproc)}")
fi

# initialization code runs once, so it is compiled without optimization
build_opts=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)
if command -v ccache >/dev/null; then
  build_opts+=(OBJCACHE=ccache)
fi

start=$SECONDS
(
  if [ -f "$dir/gen.py" ]; then
    python3 "$dir/gen.py" "$out" || exit 1
  fi

  {
    verilator --cc --exe --main --timing --assert -j 2 --output-split 8000 \
      -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -Irtl/include \
      -f "$dir/files.f" -f rtl/macros.f --top-module "tb_$name" -Mdir "$out/obj" -o "tb_$name" &&
      make -C "$out/obj" -f "Vtb_$name.mk" "${build_jobs[@]}" "${build_opts[@]}"
  } >"$out/build.log" 2>&1 || { cat "$out/build.log"; exit 2; }

  timeout 900 "$out/obj/tb_$name" +verilator+rand+reset+2 "+verilator+seed+$seed" "+vecdir=$out"
  sim=$?
  [ $sim -eq 124 ] && exit 3
  [ $sim -eq 0 ] || exit 1
  if [ -f "$dir/check.py" ]; then
    python3 "$dir/check.py" "$out" || exit 1
  fi
) >"$log" 2>&1
rc=$?
echo $((SECONDS - start)) >"$out/seconds"
reason=""
if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL\|%Error\|Assertion failed" "$log"; then
  verdict=PASS
elif [ $rc -eq 2 ]; then
  reason=build-error
elif [ $rc -eq 3 ]; then
  reason=wall-clock-timeout
fi
echo "$name $verdict $reason" >>"$2/results.txt"
echo "unit $name: $verdict $reason"
case "$verdict:$rc" in
  PASS:*) exit 0 ;;
  *:2) exit 2 ;;
  *:3) exit 3 ;;
  *) exit 1 ;;
esac
