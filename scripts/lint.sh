#!/usr/bin/env bash
# Verilator -Wall and slang on the shipped top, and the Verible format of every RTL
# file; any warning or format change fails.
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

# every rtl file must be left unchanged by the formatter under the committed flags
if ! command -v verible-verilog-format > /dev/null; then
  echo "lint: verible-verilog-format is missing"
  status=1
else
  unformatted=0
  for f in $(find rtl -name '*.sv' | sort); do
    if ! verible-verilog-format --flagfile=rtl/lint/verible.flags --verify "$f" > /dev/null 2>&1; then
      echo "lint: $f is not in Verible format"
      unformatted=$((unformatted + 1))
    fi
  done
  if [ $unformatted -eq 0 ]; then
    echo "lint: verible format clean"
  else
    status=1
  fi
fi

exit $status
