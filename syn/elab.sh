#!/usr/bin/env bash
# yosys structural checks on one build of kb_rx
set -u
syms=$1
out=$2/s$syms
mkdir -p "$out"
files=$(cat rtl/kb_rx.f rtl/macros.f | grep -v '^\s*#' | grep '\.v$' | tr '\n' ' ')

yosys -q -l "$out/yosys.log" -p "
  read_slang --std 1364-2005 -Irtl/include -GSYMS_PER_CLK=$syms --top kb_rx $files
  hierarchy -check -top kb_rx
  proc
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  tee -o $out/stat.txt stat
" >/dev/null 2>&1
rc=$?
if [ $rc -eq 0 ]; then
  echo "elab s$syms: PASS"
else
  grep -i "warning\|error\|assert" "$out/yosys.log" | head -40
  echo "elab s$syms: FAIL"
fi
exit $rc
