#!/usr/bin/env bash
# Model-check the slice protocol models with rumur.
#
#   model/run.sh            the checking runs; any error or timeout fails
#   model/run.sh variants   each design rule taken out in turn; every run must fail
#
# BUILD_DIR (default build/model) receives the generated C, binaries and logs.
# MODEL_THREADS (default 4) is the verifier's thread count on a shared host.

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${BUILD_DIR:-build/model}
limit=300
threads=${MODEL_THREADS:-4}

mkdir -p "$build" || exit 1
build=$(cd "$build" && pwd)

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found (apt package rumur, a C compiler, coreutils)" >&2
    exit 1
  fi
done

# configure NAME MODEL [CONST=VALUE ...]: copy a model with constants changed
configure() {
  local name=$1 model=$2
  shift 2
  cp "$here/$model.m" "$build/$name.m"
  for setting in "$@"; do
    local key=${setting%%=*} value=${setting#*=}
    if ! grep -q "^  $key: " "$build/$name.m"; then
      echo "model: $model has no constant $key" >&2
      return 1
    fi
    sed -i "s/^  $key: .*;/  $key: $value;/" "$build/$name.m"
  done
}

# check NAME: generate, compile and run one verifier; 0 if no error found
check() {
  local name=$1 start end status
  rumur --threads "$threads" --output "$build/$name.c" "$build/$name.m" > "$build/$name.gen.log" 2>&1 || {
    echo "model: rumur failed on $name, see $build/$name.gen.log" >&2
    return 2
  }
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread 2> "$build/$name.cc.log" || {
    echo "model: compile failed on $name, see $build/$name.cc.log" >&2
    return 2
  }
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  status=$?
  end=$(date +%s)
  if [ "$status" -eq 124 ]; then
    echo "$name: stopped after $limit s" >&2
    return 3
  fi
  printf '%-36s %10s states %5s s\n' "$name" \
    "$(grep -E '^\s+[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -1 | awk '{print $1}')" \
    "$((end - start))"
  if [ "$status" -ne 0 ] || ! grep -q 'No error found' "$build/$name.log"; then
    grep -m1 -A2 'error trace for the error' "$build/$name.log" | tail -1
    grep -m1 'liveness property .* violated' "$build/$name.log"
    return 1
  fi
  return 0
}

# The message model as written does not finish in time, so each run cuts
# it down (see model/README.rst).
MSG_MAINT="MERGES=0 IDS=1 OTHER_BANK=0"
MSG_QUEUE="MAINTENANCE=0 FILL_ERRORS=0"

checks() {
  local failed=0
  configure msg hyd_msg $MSG_MAINT && check msg || failed=1
  configure msg_queue hyd_msg $MSG_QUEUE && check msg_queue || failed=1
  configure msg_drain hyd_msg $MSG_QUEUE IDS=1 CHECK_DRAIN=1 && check msg_drain || failed=1
  configure pipe hyd_pipe && check pipe || failed=1
  configure pipe_one_sub_bank hyd_pipe SUB_BANKS=1 && check pipe_one_sub_bank || failed=1
  configure pipe_drain hyd_pipe BURST=2 CHECK_DRAIN=1 && check pipe_drain || failed=1
  return $failed
}

# Each variant takes one rule out and must be caught.
variants() {
  local failed=0 rule model result settings
  while read -r model rule settings; do
    # shellcheck disable=SC2086
    configure "${model}_no_${rule,,}" "$model" "$rule=0" $settings || { failed=1; continue; }
    check "${model}_no_${rule,,}"
    result=$?
    if [ "$result" -ne 1 ]; then
      echo "${model}_no_${rule,,}: expected a counterexample" >&2
      failed=1
    fi
  done << 'EOF'
hyd_msg FLUSH_HOLDS_WRITES MERGES=0 IDS=1 OTHER_BANK=0
hyd_msg COPY_FULL_ONLY MERGES=0 IDS=1 OTHER_BANK=0
hyd_msg INV_MARKS_ALL MERGES=0 IDS=1 OTHER_BANK=0
hyd_msg TRACKER_HOLDS_FILL MERGES=0 IDS=1 OTHER_BANK=0
hyd_msg COPY_PENDING_BIT MERGES=0 IDS=1 OTHER_BANK=0
hyd_msg COPY_YOUNGEST MERGES=0 IDS=1 OTHER_BANK=0
hyd_msg FULL_WRITE_WAITS_FILL MERGES=0 IDS=1 OTHER_BANK=0
hyd_msg READS_BLOCK_WRITES MERGES=0 IDS=1 OTHER_BANK=0
hyd_msg PARK_SAME_ID MAINTENANCE=0
hyd_msg QUEUE_KEEPS_ORDER MAINTENANCE=0
hyd_msg HEAD_EXEMPT MAINTENANCE=0
hyd_msg RESERVATION_PASSES_ON MAINTENANCE=0
hyd_msg HEAD_SEES_FREE IDS=1 OTHER_BANK=0
hyd_pipe WALKER_WAITS_FOR_PIPE
hyd_pipe COUNT_AT_DECISION
hyd_pipe FILLS_NOT_HELD
hyd_pipe RESERVE_AT_ISSUE
hyd_pipe TRACKER_HOLDS_FILL
hyd_pipe SET_BUSY
hyd_pipe PARK_SAME_ID
hyd_pipe QUEUE_KEEPS_ORDER
hyd_pipe HEAD_EXEMPT
hyd_pipe HEAD_ROTATES
hyd_pipe HEAD_SEES_FREE
hyd_pipe RESERVE_FREED_MSHR MSHRS=1
hyd_pipe RESERVE_TWO_ACCESSES SUB_BANKS=1
EOF
  return $failed
}

case "${1:-check}" in
  check) checks ;;
  variants) variants ;;
  *) echo "usage: $0 [check|variants]" >&2; exit 2 ;;
esac
exit $?
