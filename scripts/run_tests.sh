#!/usr/bin/env bash
# Builds the testbenches, then runs the tests in parallel. A test listed in
# dv/known_failures.txt may fail without failing the run.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
mkdir -p "$build/logs"
logs=$(cd "$build/logs" && pwd)
export TIMEFORMAT="%R %U %S"

# tests that share a stimulus case take it from this cache
export TND_CASE_CACHE=$(cd "$build" && pwd)/case_cache
rm -rf "$TND_CASE_CACHE"

# testbench builds with the same flags compile the Verilator runtime once (scripts/shared_object.sh)
export TND_RUNTIME_CACHE=$(cd "$build" && pwd)/runtime_cache
rm -rf "$TND_RUNTIME_CACHE"

units=$(printf '%s\n' "$@" | sed -n 's/^unit-//p')
top=$(printf '%s\n' "$@" | sed -n 's/^top-//p')

# one build or case, timed; its status and seconds go to a file of its own
timed() {
  local name=$1
  shift
  local status=0
  { time "$@" > "$logs/$name.log" 2>&1 || status=$?; } 2> "$logs/$name.time"
  echo "$status $(cat "$logs/$name.time")" > "$logs/$name.done"
}
export -f timed
export logs

# The top testbench build starts first and gets most of the cores. Its
# Verilator pass runs on one core, so the unit builds and the stimulus cases
# of the top tests are made beside it.
rm -f "$logs"/*.done "$logs/cases.list"
pids=()
if [ -n "$top" ]; then
  timed build-top make --no-print-directory build-top JOBS="$jobs" &
  pids+=($!)
  # Two processes at most, and one on two cores, because each one first runs the generator's
  # self-check (half a minute of processor time) and then writes its cases one after the other.
  cases=$( (cd dv/py && python3 -c 'import terminal; print("\n".join(sorted(terminal.CASES)))'); \
    printf '%s\n' $top | grep '^timing_point_')
  writers=$(( jobs <= 2 ? 1 : 2 ))
  for w in $(seq 1 $writers); do
    share=$(printf '%s\n' $cases | awk -v w="$w" -v n="$writers" 'NR % n == w % n')
    echo "cases-$w" >> "$logs/cases.list"
    (cd dv/py && timed "cases-$w" python3 terminal.py --out "$TND_CASE_CACHE/written" $share) &
    pids+=($!)
  done
fi
for u in $units; do
  timed "build-unit-$u" make --no-print-directory "$build/unit-$u/Vtb" JOBS=1 &
  pids+=($!)
done
for p in "${pids[@]}"; do wait "$p"; done

built=1
for name in $( [ -n "$top" ] && echo build-top) $(printf 'build-unit-%s\n' $units); do
  status=1
  read -r status _ < "$logs/$name.done" 2> /dev/null
  if [ "$status" != 0 ]; then
    echo "FAIL  ${name/-/ of }"
    tail -20 "$logs/$name.log" | sed 's/^/    /'
    built=0
  fi
done
[ $built = 1 ] || exit 1

# a case that could not be written is written again by its tests, which then fail
for name in $(cat "$logs/cases.list" 2> /dev/null); do
  read -r status _ < "$logs/$name.done" 2> /dev/null || status=1
  [ "$status" = 0 ] || echo "some stimulus cases were not written, see $logs/$name.log"
done

# longest first, by the seconds in dv/tb/test_seconds.txt; a test not listed there
# is taken as the longest, so that a new test never ends the run alone
order=$(for t in "$@"; do
  secs=$(awk -v t="$t" '$1 == t {print $2}' dv/tb/test_seconds.txt 2>/dev/null)
  echo "${secs:-100000} $t"
done | sort -s -k1,1nr | awk '{print $2}')

# one test: its result line goes to a file of its own
run_one() {
  local t=$1
  local log=$logs/$t.log
  local result=fail
  local status=0
  { time make --no-print-directory "run-$t" > "$log" 2>&1 || status=$?; } 2> "$logs/$t.time"
  if [ $status = 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    result=pass
  fi
  read -r wall user sys < "$logs/$t.time"
  echo "$result ${wall%.*} $user $sys" > "$logs/$t.result"
}
export -f run_one

rm -f "$logs"/*.result
printf '%s\n' $order | xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0
failed=0
expected=0
for t in "$@"; do
  if [ -f "$logs/$t.result" ]; then
    read -r result secs _ < "$logs/$t.result"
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

# processor time of the builds, the cases and the tests
cat "$logs"/*.done 2> /dev/null | awk '{b += $3 + $4} END {printf "builds and cases: %.1f processor minutes\n", b / 60}'
cat "$logs"/*.result 2> /dev/null | awk '{t += $3 + $4} END {printf "tests: %.1f processor minutes\n", t / 60}'
echo "known failures: $expected"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
