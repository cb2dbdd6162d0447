#!/usr/bin/env bash
# Compiles a Verilator runtime object once for every testbench build of a run that
# compiles it with the same command, and copies it into the other builds.
set -eu
cache=$1
object=$2
shift 2
mkdir -p "$cache"
key=$(printf '%s\n' "$@" | sha256sum | cut -c1-16)
stem=$cache/$(basename "$object" .o)-$key

# a build that wants an object another build is compiling waits for it
exec 9> "$stem.lock"
flock 9
if [ -f "$stem.o" ]; then
  cp "$stem.o" "$object"
  if [ -f "$stem.d" ]; then cp "$stem.d" "${object%.o}.d"; fi
  exit 0
fi
"$@"
if [ -f "${object%.o}.d" ]; then cp "${object%.o}.d" "$stem.d"; fi
cp "$object" "$stem.o.tmp"
mv "$stem.o.tmp" "$stem.o"
