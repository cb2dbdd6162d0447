#!/usr/bin/env bash
# Builds the testbenches, then runs the tests in parallel. A test listed in
# dv/known_failures.txt may fail without failing the run.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
logs=$build/logs
mkdir -p "$logs"

# builds first, one at a time, each using every core
units=$(printf '%s\n' "$@" | sed -n 's/^unit-//p')
for u in $units; do
  if ! make --no-print-directory "$build/unit-$u/Vtb" > "$logs/build-unit-$u.log" 2>&1; then
    echo "FAIL  build of unit-$u"
    tail -20 "$logs/build-unit-$u.log" | sed 's/^/    /'
    exit 1
  fi
done
if printf '%s\n' "$@" | grep -q '^top-'; then
  if ! make --no-print-directory build-top > "$logs/build-top.log" 2>&1; then
    echo "FAIL  build of the top testbench"
    tail -20 "$logs/build-top.log" | sed 's/^/    /'
    exit 1
  fi
fi

# one test: its result line goes to a file of its own
run_one() {
  local t=$1
  local log=$logs/$t.log
  local start=$(date +%s)
  local result=fail
  if make --no-print-directory "run-$t" > "$log" 2>&1 && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    result=pass
  fi
  echo "$result $(( $(date +%s) - start ))" > "$logs/$t.result"
}
export -f run_one
export logs

# tests that share a stimulus case generate it once per run and copy it
export TND_CASE_CACHE=$(cd "$build" && pwd)/case_cache
rm -rf "$TND_CASE_CACHE"

rm -f "$logs"/*.result
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0
failed=0
expected=0
for t in "$@"; do
  if [ -f "$logs/$t.result" ]; then
    read -r result secs < "$logs/$t.result"
  else
    result=fail
    secs=0
  fi
  if grep -qx "$t" <<< "$known"; then
    if [ "$result" = fail ]; then
      echo "XFAIL $t (${secs}s, known failure)"
      expected=$((expected + 1))
      continue
    fi
    echo "XPASS $t (${secs}s, listed as a known failure but passed)"
  fi
  if [ "$result" = pass ]; then
    echo "PASS  $t (${secs}s)"
    passed=$((passed + 1))
  else
    echo "FAIL  $t (${secs}s)"
    tail -20 "$logs/$t.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done
echo "known failures: $expected"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
