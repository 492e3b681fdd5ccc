#!/usr/bin/env bash
# Throttle unit testbench under the simulator and Verilator on fixed seeds
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
out=${HYD_BUILD_DIR:-$root/build/unit/throttle}
seeds=${SEEDS:-"1 2 3"}
tests=7
list=dv/unit/throttle/throttle_tb.f
top=throttle_tb
mkdir -p "$out"

# The simulator's command line comes from the tool include
. dv/unit/sim_vars.sh

passed=0
failed=0

# Counts the PASS and FAIL lines of one run; a run that exits badly or reports
# fewer tests than the bench holds counts as a failure.
tally() {
  local name=$1 log=$2 rc=$3
  local ok bad
  ok=$(grep -c '^PASS ' "$log")
  bad=$(grep -c '^FAIL ' "$log")
  grep -E '^FAIL ' "$log" | sed "s/^/  $name: /"
  if [ "$rc" -ne 0 ] && [ "$bad" -eq 0 ]; then
    bad=1
    echo "  $name: exit $rc ($log)"
  fi
  if [ $((ok + bad)) -lt $tests ]; then
    bad=$((bad + tests - ok - bad))
    echo "  $name: only $ok of $tests tests reported ($log)"
  fi
  echo "$name: $ok passed, $bad failed"
  passed=$((passed + ok))
  failed=$((failed + bad))
}

# Simulator
for seed in $seeds; do
  log=$out/sim.$seed.log
  $sim -f $list $sim_top $top $sim_seed "$seed" > "$log" 2>&1
  tally "simulator seed $seed" "$log" $?
done

# Verilator, from a random initial state
build_log=$out/verilator.build.log
if verilator --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
  -j "$(nproc)" --top-module $top -Mdir "$out/verilator" -f $list > "$build_log" 2>&1; then
  for seed in $seeds; do
    log=$out/verilator.$seed.log
    "$out/verilator/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1
    tally "verilator seed $seed" "$log" $?
  done
else
  echo "verilator build failed ($build_log)"
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
