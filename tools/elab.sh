#!/usr/bin/env bash
# Design rules of one build top: no latch, loop, undriven or multiply driven net
# Usage: tools/elab.sh TOP FLAT_FILE_LIST OUT_DIR
set -euo pipefail

top=$1
flist=$2
out=$3

command -v gatesyn > /dev/null || { echo "gatesyn is not on PATH"; exit 1; }
mkdir -p "$out"
record=$out/lint.json
rm -f "$record"

# The macros' simulation models stand in the list; they are black boxes here.
boxes=()
for model in $(grep '/macros/' "$flist" || true); do
  boxes+=(--blackbox "$(basename "$model" .sv)")
done

set +e
gatesyn --run-record "$record" lint --top "$top" --rules chip --no-latches \
  "${boxes[@]}" -f "$flist"
status=$?
set -e

# Only a record that says pass, with the exit code we saw, passes.
python3 - "$record" "$status" << 'PYEOF'
import json, sys
path, status = sys.argv[1], int(sys.argv[2])
try:
    record = json.load(open(path))
except (OSError, ValueError) as error:
    sys.exit(f"elab: no readable run record ({error})")
checks = {check["name"]: check["state"] for check in record.get("checks", [])}
print(f"elab: end {record.get('end')}, exit {record.get('exit_code')}, rules {checks.get('lint_rules')}, "
      f"warnings {record.get('counts', {}).get('warnings')}")
for reason in record.get("reasons", []):
    print(f"elab: {reason.get('code')} {reason.get('detail')}")
ok = (record.get("end") == "pass" and record.get("exit_code") == status == 0
      and checks.get("lint_rules") == "pass")
sys.exit(0 if ok else 1)
PYEOF
