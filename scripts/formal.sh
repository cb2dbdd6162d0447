#!/usr/bin/env bash
# Runs every task of every dv/formal/*.sby; a task passes only when sby ends with PASS.
set -u
cd "$(dirname "$0")/.."
build=$(mkdir -p "${BUILD:-build}/formal" && cd "${BUILD:-build}/formal" && pwd)
jobs=${JOBS:-$(nproc)}

if ! command -v sby > /dev/null || ! command -v yosys-smtbmc > /dev/null; then
  echo "formal: sby or yosys-smtbmc is missing"
  exit 1
fi

# one line per task: file and task name
list=$(for f in dv/formal/*.sby; do
  awk -v f="$(basename "$f")" '/^\[tasks\]/ {t = 1; next} /^\[/ {t = 0} t && NF {print f, $1}' "$f"
done)
if [ -z "$list" ]; then
  echo "formal: no tasks found in dv/formal"
  exit 1
fi

run_task() {
  local file=$1 task=$2
  local dir=$build/${file%.sby}_$task
  local start=$(date +%s)
  (cd dv/formal && timeout "${FORMAL_LIMIT:-1800}" sby -f -d "$dir" "$file" "$task" > /dev/null 2>&1)
  local result
  result=$(grep -o 'DONE ([A-Z]*' "$dir/logfile.txt" 2>/dev/null | tail -1 | cut -c7-)
  echo "${result:-ERROR} $(( $(date +%s) - start ))" > "$build/${file%.sby}_$task.result"
}
export -f run_task
export build

rm -f "$build"/*.result
echo "$list" | xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1"'

status=0
while read -r file task; do
  name=${file%.sby}_$task
  read -r result secs < "$build/$name.result" 2> /dev/null || result=ERROR
  if [ "$result" = PASS ]; then
    echo "PASS  formal $name (${secs}s)"
  else
    echo "FAIL  formal $name: ${result}, see $build/$name/logfile.txt"
    status=1
  fi
done <<< "$list"
exit $status
