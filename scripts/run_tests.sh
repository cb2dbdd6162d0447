#!/usr/bin/env bash
# Runs make targets as tests; a test listed in dv/known_failures.txt may fail without failing the run.
set -u
cd "$(dirname "$0")/.."
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
passed=0
failed=0
expected=0
mkdir -p build/logs
for t in "$@"; do
  log=build/logs/$t.log
  start=$(date +%s)
  if make --no-print-directory "$t" > "$log" 2>&1 && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    result=pass
  else
    result=fail
  fi
  secs=$(( $(date +%s) - start ))
  if grep -qx "$t" <<< "$known"; then
    if [ $result = fail ]; then
      echo "XFAIL $t (${secs}s, known failure)"
      expected=$((expected + 1))
      continue
    fi
    echo "XPASS $t (${secs}s, listed as a known failure but passed)"
  fi
  if [ $result = pass ]; then
    echo "PASS  $t (${secs}s)"
    passed=$((passed + 1))
  else
    echo "FAIL  $t (${secs}s)"
    tail -20 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done
echo "known failures: $expected"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
