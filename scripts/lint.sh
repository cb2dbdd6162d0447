#!/usr/bin/env bash
# Verilator -Wall and slang on the shipped top and on every module alone, and the
# Verible format of every RTL file; any warning or format change fails.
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

# every module of the RTL elaborated alone with its own parameter defaults, in both
# tools: a default that only an instance above can make good fails here
# (rtl/lint/alone.vlt lets through the one warning a module alone must give)
rm -rf build/lint/alone
mkdir -p build/lint/alone
expand() {
  local line
  while read -r line; do
    case "$line" in
      -f\ *) expand < "${line#-f }" ;;
      *.sv) echo "$line" ;;
    esac
  done
}
modules=""
for f in $(expand < rtl/tnd.f | grep -v '_pkg\.sv$'); do
  m=$(basename "$f" .sv)
  if ! grep -qE "^module $m( |;|\(|#|$)" "$f"; then
    echo "lint: $f does not declare module $m"
    status=1
  fi
  modules="$modules $m"
done
for tool in slang verilator; do
  if ! command -v $tool > /dev/null; then
    echo "lint: $tool is missing"
    status=1
  fi
done
if [ -z "$modules" ]; then
  echo "lint: no module found to elaborate alone"
  status=1
else
  printf '%s\n' $modules | xargs -P "$(nproc)" -I{} sh -c '
    slang -f rtl/tnd.f -f rtl/macros/macros_sim.f --top {} > build/lint/alone/{}.slang 2>&1
    echo $? > build/lint/alone/{}.slang.rc
    verilator --lint-only -Wall rtl/lint/verilator.vlt rtl/lint/alone.vlt -f rtl/tnd.f \
      -f rtl/macros/macros_sim.f --top-module {} > build/lint/alone/{}.verilator 2>&1
    echo $? > build/lint/alone/{}.verilator.rc'
  alone_bad=0
  for m in $modules; do
    log=build/lint/alone/$m
    if [ "$(cat $log.slang.rc 2>/dev/null)" != 0 ] || grep -qE 'warning:|error:' $log.slang ||
      ! grep -q 'Build succeeded: 0 errors, 0 warnings' $log.slang; then
      echo "lint: slang on $m alone reported problems"
      grep -E 'warning:|error:' $log.slang | head -10
      alone_bad=$((alone_bad + 1))
    fi
    if [ "$(cat $log.verilator.rc 2>/dev/null)" != 0 ] ||
      grep -q '^%' $log.verilator; then
      echo "lint: verilator on $m alone reported problems"
      grep '^%' $log.verilator | head -10
      alone_bad=$((alone_bad + 1))
    fi
  done
  if [ $alone_bad -eq 0 ]; then
    echo "lint: $(echo $modules | wc -w) modules elaborate alone with their defaults, clean"
  else
    status=1
  fi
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
