#!/usr/bin/env bash
# Counts multipliers with an operand wider than 8 bits after Yosys width reduction, by source file.
set -u
cd "$(dirname "$0")/.."
mkdir -p build/mults
export TMPDIR=/tmp
files=$(grep -hv '^-f' rtl/common/common.f rtl/*/*.f | grep -v '^$' | tr "\n" " ")
macros=$(grep -v "^$" rtl/macros/macros_sim.f | tr "\n" " ")
cat > build/mults/mults.ys <<YS
read_slang -D SYNTHESIS $files $macros --top tnd_top
hierarchy -top tnd_top
proc
opt_expr
opt_clean
wreduce
opt_clean
select t:\$mul r:A_WIDTH>8 %i t:\$mul r:B_WIDTH>8 %i %u
tee -q -o build/mults/cells.txt dump %
log MULTS_COMPLETE
YS
yosys -q -l build/mults/yosys.log -s build/mults/mults.ys > /dev/null 2>&1
rc=$?
if [ $rc -ne 0 ] || ! grep -q MULTS_COMPLETE build/mults/yosys.log; then
  echo "mults: yosys failed (exit $rc)"
  exit 1
fi
grep -E '^ *attribute .src' build/mults/cells.txt | sed -E 's/.*"([^:"]+):.*/\1/' | sort | uniq -c > build/mults/by_file.txt
total=$(awk '{s += $1} END {print s + 0}' build/mults/by_file.txt)
cat build/mults/by_file.txt
echo "mults: $total multipliers wider than 8x8 (limit 64)"
[ "$total" -le 64 ]
