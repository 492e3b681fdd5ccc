#!/usr/bin/env bash
# Design rules of one build top: no latch, loop, undriven or multiply driven net,
# and no read past the end of an array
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
  "${boxes[@]}" -f "$flist" 2>&1 | tee "$out/lint.log"
status=${PIPESTATUS[0]}
set -e

# Only a record that says pass, with the exit code we saw, passes. SV-276 marks
# an index that can pass the end of what it reads, which leaves the netlist free
# to return any value there, so it fails the check too. gatesyn prints at most
# 20 messages of one code and names each array once, so the count comes from
# the record.
python3 - "$record" "$status" "$out/lint.log" << 'PYEOF'
import json, re, sys
path, status, log = sys.argv[1], int(sys.argv[2]), sys.argv[3]
try:
    record = json.load(open(path))
except (OSError, ValueError) as error:
    sys.exit(f"elab: no readable run record ({error})")
checks = {check["name"]: check["state"] for check in record.get("checks", [])}
print(f"elab: end {record.get('end')}, exit {record.get('exit_code')}, rules {checks.get('lint_rules')}, "
      f"warnings {record.get('counts', {}).get('warnings')}")
for reason in record.get("reasons", []):
    print(f"elab: {reason.get('code')} {reason.get('detail')}")
counts = record.get("counts", {})
by_code = counts.get("warnings_by_code")
if not isinstance(by_code, dict) or sum(by_code.values()) != counts.get("warnings"):
    sys.exit("elab: the record does not count its warnings by code")
printed = len(re.findall(r"\[SV-276\]", open(log, errors="replace").read()))
past_end = max(by_code.get("SV-276", 0), printed)
if past_end:
    print(f"elab: {past_end} reads past the end of an array (SV-276)")
ok = (record.get("end") == "pass" and record.get("exit_code") == status == 0
      and checks.get("lint_rules") == "pass" and past_end == 0)
sys.exit(0 if ok else 1)
PYEOF
