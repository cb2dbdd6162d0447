#!/usr/bin/env bash
# Writes dv/tb/test_seconds.txt from the results of the last make test in BUILD.
set -eu
cd "$(dirname "$0")/.."
logs=${BUILD:-build}/logs
ls "$logs"/*.result > /dev/null
{
  echo "# processor seconds of each test in a full make test (wall seconds where the run did"
  echo "# not record them), written by make test-seconds; make test starts the longest first"
  for f in "$logs"/*.result; do
    read -r _ wall user sys < "$f"
    name=$(basename "$f" .result)
    if [ -n "${user:-}" ]; then
      awk -v n="$name" -v u="$user" -v s="$sys" 'BEGIN {printf "%s %d\n", n, u + s + 0.5}'
    else
      echo "$name $wall"
    fi
  done | sort -k2,2nr -k1,1
} > dv/tb/test_seconds.txt
echo "wrote dv/tb/test_seconds.txt from $logs"
