#!/usr/bin/env bash
# verilator -Wall and slang on one build of kb_rx
set -u
syms=$1
out=$2/s$syms
mkdir -p "$out"
list=rtl/kb_rx.f
fail=0
start=$SECONDS

# the two tools run side by side
verilator --lint-only -Wall -Irtl/include -f "$list" -f rtl/macros.f --top-module kb_rx \
  -GSYMS_PER_CLK="$syms" syn/lint_waivers.vlt >"$out/verilator.log" 2>&1 &
verilator_pid=$!
slang --std 1364-2005 -Irtl/include -f "$list" -f rtl/macros.f --top kb_rx -GSYMS_PER_CLK="$syms" \
  >"$out/slang.log" 2>&1
slang_rc=$?
wait $verilator_pid
verilator_rc=$?

if [ $verilator_rc -ne 0 ]; then
  cat "$out/verilator.log"
  fail=1
fi
if [ $slang_rc -ne 0 ]; then
  cat "$out/slang.log"
  fail=1
fi

echo "lint s$syms: $([ $fail -eq 0 ] && echo PASS || echo FAIL) in $((SECONDS - start)) s"
exit $fail
