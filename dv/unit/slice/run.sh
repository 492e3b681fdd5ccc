#!/usr/bin/env bash
# Slice unit tests: directed and random, three configurations under the simulator, the reduced one under Verilator
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${HYD_BUILD_DIR:-$root/build/unit/slice}
mkdir -p "$out"
cd "$root" || exit 1

# Simulator command line, from the tool include
. dv/unit/sim_vars.sh

passed=0
failed=0

# A run passes on exit 0 with its PASS line and no error in the log
judge() {
  local name=$1 rc=$2 log=$3 test=$4
  if [ "$rc" -eq 0 ] && grep -q "^PASS $test" "$log" && ! grep -qE '^ERROR|%Error|^FAIL' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    echo "FAIL $name (exit $rc, $log)"
    grep -m 5 -E 'ERROR|Error|FAIL' "$log"
  fi
}

# configuration, define, test, seed, requests per port
runs=(
  "reduced - hit_latency 1 0"
  "reduced - dr1 1 0"
  "reduced - dr2 1 0"
  "reduced - dr3 1 0"
  "reduced - sr3 1 0"
  "reduced - errors 1 0"
  "reduced - noway 1 0"
  "reduced - youngest 1 0"
  "reduced - caps 1 0"
  "reduced - flush_pending 1 0"
  "reduced - flush_writes 1 0"
  "reduced - clean_inv 1 0"
  "reduced - clean_scope 1 0"
  "reduced - power_fail 1 0"
  "reduced - events 1 0"
  "reduced - stash 1 0"
  "reduced - watermark 1 0"
  "reduced - youngest_cap 1 0"
  "reduced - flush_hold 1 0"
  "reduced - walk_rate 1 0"
  "reduced - cap_keep 1 0"
  "reduced - count_lag 1 0"
  "reduced - wait_queue 1 0"
  "reduced - full_mshr 1 0"
  "reduced - miss_then_hit 1 0"
  "reduced - write_burst 1 0"
  "reduced - random 1 1500"
  "reduced - random 2 1500"
  "reduced - random 3 1500"
  "array SLICE_TB_ARRAY hit_latency 1 0"
  "array SLICE_TB_ARRAY dr2 1 0"
  "array SLICE_TB_ARRAY random 1 400"
  "array SLICE_TB_ARRAY caps 1 0"
  "array SLICE_TB_ARRAY flush_writes 1 0"
  "array SLICE_TB_ARRAY walk_rate 1 0"
  "array SLICE_TB_ARRAY wait_queue 1 0"
  "array SLICE_TB_ARRAY full_mshr 1 0"
  "edge SLICE_TB_EDGE wait_queue 1 0"
  "edge SLICE_TB_EDGE hit_latency 1 0"
  "edge SLICE_TB_EDGE random 1 400"
  "edge SLICE_TB_EDGE caps 1 0"
)

for run in "${runs[@]}"; do
  set -- $run
  config=$1 define=$2 test=$3 seed=$4 requests=$5
  log=$out/sim-$config-$test-$seed.log
  if [ -z "$sim" ]; then
    echo "no simulator command in tools/tools.mk" > "$log"
    judge "sim $config $test seed $seed" 1 "$log" "$test"
    continue
  fi
  defines=""
  [ "$define" != "-" ] && defines="$sim_define$define"
  $sim -f dv/unit/slice/slice_tb.f $defines $sim_top hyd_slice_tb $sim_seed "$seed" \
    +TEST="$test" +REQUESTS="$requests" > "$log" 2>&1
  judge "sim $config $test seed $seed" $? "$log" "$test"
done

# Verilator, reduced configuration; C++ optimization off because the build dominates
obj=$out/verilator
log=$out/verilator-build.log
if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
  -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -f dv/unit/slice/slice_tb.f --top-module hyd_slice_tb -Mdir "$obj" > "$log" 2>&1; then
  for run in "hit_latency 1 0" "dr1 1 0" "dr2 1 0" "dr3 1 0" "sr3 1 0" "errors 1 0" "noway 1 0" "youngest 1 0" "caps 1 0" "flush_pending 1 0" "flush_writes 1 0" "clean_inv 1 0" "clean_scope 1 0" "power_fail 1 0" "events 1 0" "stash 1 0" "watermark 1 0" "youngest_cap 1 0" "flush_hold 1 0" "walk_rate 1 0" "cap_keep 1 0" "count_lag 1 0" "wait_queue 1 0" "full_mshr 1 0" "miss_then_hit 1 0" "write_burst 1 0" "random 1 1000"; do
    set -- $run
    test=$1 seed=$2 requests=$3
    runlog=$out/verilator-$test-$seed.log
    "$obj/Vhyd_slice_tb" +TEST="$test" +REQUESTS="$requests" +verilator+seed+"$seed" > "$runlog" 2>&1
    judge "verilator reduced $test seed $seed" $? "$runlog" "$test"
  done
else
  judge "verilator build" 1 "$log" build
fi

echo "slice: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
