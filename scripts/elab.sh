#!/usr/bin/env bash
# Yosys reads the whole design; a latch, a combinational loop, an undriven or a
# multiply driven net fails, and so does a run that does not reach its last check.
set -u
cd "$(dirname "$0")/.."
mkdir -p build/elab
export TMPDIR=/tmp
files=$(grep -hv '^-f' rtl/common/common.f rtl/*/*.f | grep -v '^$' | grep -v macros_sim | tr "\n" " ")
macros=$(grep -v "^$" rtl/macros/macros_sim.f | tr "\n" " ")
cat > build/elab/elab.ys <<YS
read_slang -D SYNTHESIS $files $macros --top tnd_top
hierarchy -check -top tnd_top
proc
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
tee -o build/elab/stat.txt stat
log ELAB_COMPLETE
YS
yosys -q -l build/elab/yosys.log -s build/elab/elab.ys > /dev/null 2>&1
rc=$?
if [ $rc -ne 0 ] || ! grep -q ELAB_COMPLETE build/elab/yosys.log; then
  echo "elab: failed (yosys exit $rc)"
  grep -iE 'error|warning|latch|loop|driver|undriven' build/elab/yosys.log | head -40
  exit 1
fi
echo "elab: no latch, loop, undriven or multiply driven net"
