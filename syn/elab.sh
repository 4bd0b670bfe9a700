#!/usr/bin/env bash
# yosys structural checks on one build of kb_rx, unit by unit
set -u
syms=$1
out=$2/s$syms
jobs=${ELAB_JOBS:-3}
mkdir -p "$out"
rm -f "$out"/*.il "$out"/*.rc
files=$(cat rtl/kb_rx.f rtl/macros.f | grep -v '^\s*#' | grep '\.v$' | tr '\n' ' ')
units=$(sed -n 's/^  \(kb_[a-z0-9_]*\) #($/\1/p' rtl/top/kb_rx.v)
if [ -z "$units" ]; then
  echo "elab s$syms: no unit instances found in kb_rx"
  exit 1
fi
export syms out files

# Each unit is elaborated alone with the parameters that kb_rx gives it and
# checked whole. It then leaves its combinational skeleton for the top run:
# registers, synchronous read ports and memory writes are removed, what they
# drove becomes a free input, and only logic that reaches an output is kept.
# The large build has procedural loops of 4,096 iterations (kb_cpr_window,
# the register loop of kb_ea_coef), past the default unroll limit of 4,000 in
# the slang frontend, so the limit is raised.
check_unit() {
  unit=$1
  start=$SECONDS
  yosys -q -l "$out/$unit.log" -p "
    read_slang --std 1364-2005 --unroll-limit 100000 -Irtl/include -GSYMS_PER_CLK=$syms --top $unit $files
    hierarchy -check -top $unit
    proc
    flatten
    opt_clean
    check -assert
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
    tee -q -o $out/$unit.stat stat
    delete t:\$*dff* t:\$ff t:\$sr t:\$memwr* t:\$meminit* t:\$memrd* r:CLK_ENABLE=1 %i
    opt_clean
    setundef -undriven -anyseq
    opt_clean
    write_rtlil $out/$unit.comb.il
  " >/dev/null 2>&1
  rc=$?
  echo $rc >"$out/$unit.rc"
  echo "elab s$syms $unit: $([ $rc -eq 0 ] && echo PASS || echo FAIL) in $((SECONDS - start)) s"
}
export -f check_unit

# largest units first
ordered=$(for unit in $units; do
  dir=rtl/units/${unit#kb_}
  echo "$(cat "$dir"/*.v 2>/dev/null | wc -c) $unit"
done | sort -rn | cut -d' ' -f2)
printf '%s\n' $ordered | xargs -P "$jobs" -I{} bash -c 'check_unit {}'

fail=0
for unit in $units; do
  if [ "$(cat "$out/$unit.rc" 2>/dev/null)" != 0 ]; then
    grep -i "warning\|error\|assert" "$out/$unit.log" | head -20
    fail=1
  fi
done

# The top is read with every unit as a black box, so that each port
# connection is checked against the unit's port directions. The skeletons
# then replace the black boxes and the flattened result is checked for
# combinational loops through more than one unit.
comb=$(for unit in $units; do printf '%s ' "$out/$unit.comb.il"; done)
boxes=$(for unit in $units; do printf -- '--blackboxed-module %s ' "$unit"; done)
if [ $fail -eq 0 ]; then
  yosys -q -l "$out/kb_rx.log" -p "
    read_slang --std 1364-2005 -Irtl/include -GSYMS_PER_CLK=$syms --top kb_rx $boxes $files
    hierarchy -check -top kb_rx
    check -assert
    write_rtlil $out/kb_rx.box.il
  " >/dev/null 2>&1 || fail=1
fi

# An input left open at an instance has no net, so the check above cannot see
# it. Every input of each black box must appear among its instance's
# connections.
if [ $fail -eq 0 ]; then
  awk '
    FNR == 1 { pass++ }
    /^module / { module = substr($2, 2) }
    pass == 1 && /^  wire / && / input / { inputs[module] = inputs[module] " " substr($NF, 2) }
    pass == 2 && /^  cell / { type = substr($2, 2); cell = substr($3, 2); split("", seen) }
    pass == 2 && /^    connect / && cell != "" { seen[substr($2, 2)] = 1 }
    pass == 2 && /^  end$/ && cell != "" {
      count = split(inputs[type], names, " ")
      for (i = 1; i <= count; i++) if (!(names[i] in seen)) { print cell "." names[i] " is not connected"; bad = 1 }
      cell = ""
    }
    END { exit bad }
  ' "$out/kb_rx.box.il" "$out/kb_rx.box.il" || fail=1
fi
if [ $fail -eq 0 ]; then
  # the skeletons take no parameters
  unset_params=$(sed -n 's/^    parameter \\\([A-Za-z0-9_]*\) .*/-unset \1/p' "$out/kb_rx.box.il" | sort -u | tr '\n' ' ')
  yosys -q -l "$out/kb_rx.comb.log" -p "
    read_rtlil $out/kb_rx.box.il
    setparam $unset_params t:kb_*
    delete $(printf '=%s ' $units)
    read_rtlil $comb
    hierarchy -check -top kb_rx
    flatten
    opt_clean
    check -assert
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  " >/dev/null 2>&1 || fail=1
  [ $fail -eq 0 ] || grep -i "warning\|error\|assert" "$out/kb_rx.log" "$out/kb_rx.comb.log" | head -20
fi

echo "elab s$syms: $([ $fail -eq 0 ] && echo PASS || echo FAIL)"
exit $fail
