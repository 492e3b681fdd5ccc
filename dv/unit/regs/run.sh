#!/usr/bin/env bash
# Register block unit test, both builds, under the simulator and Verilator.
# Usage: dv/unit/regs/run.sh [SEED]   (OUT sets the output folder, default build/unit/regs)
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
seed=${1:-${SEED:-1}}
out=${OUT:-build/unit/regs}
mkdir -p "$out"

# The simulator's command line comes from the tool include
. dv/unit/sim_vars.sh

passed=0
failed=0

# Adds one run's case counts; a run that fails or prints no summary counts as a failure
tally() {
  local name=$1 status=$2 log=$3 line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
  if [ -z "$line" ]; then
    echo "FAIL $name: no summary (see $log)"
    failed=$((failed + 1))
    return
  fi
  passed=$((passed + ${line%% passed*}))
  failed=$((failed + $(echo "$line" | sed 's/.*, \([0-9]*\) failed/\1/')))
  if [ "$status" -ne 0 ] && [ "${line##*, }" = "0 failed" ]; then
    echo "FAIL $name: exit status $status (see $log)"
    failed=$((failed + 1))
  fi
  echo "$name: $line"
}

# Verilator builds run in the background while the simulator runs
for build in array edge; do
  define=""
  [ "$build" = edge ] && define="+define+HYD_BUILD_EDGE"
  (verilator --binary --timing --assert -j 4 $define --top-module regs_tb \
    -f dv/unit/regs/regs_tb.f -Mdir "$out/verilator_$build" -o regs_tb \
    > "$out/verilator_build_$build.log" 2>&1) &
done

for build in array edge; do
  define=""
  [ "$build" = edge ] && define="${sim_define}HYD_BUILD_EDGE"
  if [ -z "$sim" ]; then
    echo "no simulator command in tools/tools.mk" > "$out/sim_$build.log"
    status=1
  else
    $sim -f dv/unit/regs/regs_tb.f $sim_top regs_tb $sim_seed "$seed" $define \
      > "$out/sim_$build.log" 2>&1
    status=$?
  fi
  tally "simulator $build" "$status" "$out/sim_$build.log"
done

wait
for build in array edge; do
  if [ -x "$out/verilator_$build/regs_tb" ]; then
    "$out/verilator_$build/regs_tb" "+verilator+seed+$seed" > "$out/verilator_$build.log" 2>&1
    status=$?
  else
    cp "$out/verilator_build_$build.log" "$out/verilator_$build.log"
    status=1
  fi
  tally "verilator $build" "$status" "$out/verilator_$build.log"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
