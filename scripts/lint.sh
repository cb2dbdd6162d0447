#!/usr/bin/env bash
# Verilator -Wall and slang on the shipped top; any warning fails.
set -u
cd "$(dirname "$0")/.."
mkdir -p build/lint
status=0

verilator --lint-only -Wall rtl/lint/verilator.vlt -f rtl/tnd.f -f rtl/macros/macros_sim.f \
  --top-module tnd_top > build/lint/verilator.log 2>&1
rc=$?
if [ $rc -ne 0 ] || grep -q '^%' build/lint/verilator.log; then
  echo "lint: verilator reported problems"
  grep '^%' build/lint/verilator.log | head -50
  status=1
else
  echo "lint: verilator -Wall clean"
fi

slang -f rtl/tnd.f -f rtl/macros/macros_sim.f --top tnd_top > build/lint/slang.log 2>&1
rc=$?
if [ $rc -ne 0 ] || grep -qE 'warning:|error:' build/lint/slang.log || ! grep -q 'Build succeeded: 0 errors, 0 warnings' build/lint/slang.log; then
  echo "lint: slang reported problems"
  grep -E 'warning:|error:' build/lint/slang.log | head -50
  status=1
else
  echo "lint: slang clean"
fi

exit $status
