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

# A test listed in shared_models.txt runs on the model of another test, with
# its own stimulus and the plusargs given there.
model=$name
extra=()
read -r _ shared plusargs < <(grep -E "^$name\s" dv/unit/shared_models.txt 2>/dev/null)
if [ -n "${shared:-}" ]; then
  model=$shared
  read -r -a extra <<<"${plusargs:-}"
fi
mdir=$2/$model
mkdir -p "$mdir"

# A model is built once per run of the suite, which starts by touching the
# started file, and the lock keeps two tests from building it at once.
[ -f "$2/started" ] || touch "$2/started"

# Under make -j the C++ compile joins the caller's job slots, so parallel
# tests share the cores instead of each starting its own full-width build.
if [[ " ${MAKEFLAGS:-} " == *jobserver* ]]; then
  build_jobs=()
else
  build_jobs=(-j "${VERILATOR_JOBS:-$(nproc)}")
fi

# initialization code runs once, so it is compiled without optimization
build_opts=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)

# line and branch coverage of the same run, read by make coverage
cover_opts=()
cover_args=()
rm -f "$out/coverage.dat"
if [ "${COVERAGE:-0}" = 1 ] && ! grep -qE "^($name|$model)\s" dv/unit/coverage_off.txt; then
  cover_opts=(--coverage-line --coverage-user)
  cover_args=("+verilator+coverage+file+$out/coverage.dat")
fi
if command -v ccache >/dev/null; then
  build_opts+=(OBJCACHE=ccache)
fi

start=$SECONDS
(
  if [ -f "$dir/gen.py" ]; then
    python3 "$dir/gen.py" "$out" || exit 1
  fi

  exec 9>"$mdir/build.lock"
  flock 9
  if [ ! "$mdir/obj/built" -nt "$2/started" ] || [ "$(cat "$mdir/obj/coverage" 2>/dev/null)" != "${cover_opts[*]}" ]; then
    rm -f "$mdir/obj/built"
    {
      verilator --cc --exe --main --timing --assert -j 2 --output-split 8000 \
        -Wno-fatal -Wno-lint -Wno-style \
        --x-initial unique --x-assign unique -Irtl/include "${cover_opts[@]}" \
        -f "dv/unit/$model/files.f" -f rtl/macros.f --top-module "tb_$model" -Mdir "$mdir/obj" -o "tb_$model" &&
        make -C "$mdir/obj" -f "Vtb_$model.mk" "${build_jobs[@]}" "${build_opts[@]}" &&
        echo "${cover_opts[*]}" >"$mdir/obj/coverage" &&
        touch "$mdir/obj/built"
    } >"$out/build.log" 2>&1 || { cat "$out/build.log"; exit 2; }
  fi
  flock -u 9

  timeout 900 "$mdir/obj/tb_$model" +verilator+rand+reset+2 "+verilator+seed+$seed" "+vecdir=$out" "${extra[@]}" "${cover_args[@]}"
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
