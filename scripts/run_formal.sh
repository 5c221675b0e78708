#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run every unit's proofs and count the tasks
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out_root="$root/build/formal"
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
[ "$TERM" = "dumb" ] && export TERM=xterm

for tool in sby yosys yosys-abc yices-smt2; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

passed=0
failed=0
mkdir -p "$out_root"

# A unit's prove.sh prints one PASS or FAIL line per task and exits non-zero
# on any failure. A non-zero exit without a FAIL line, or no line at all, is
# counted as one more failure so that a crash never reads as a pass.
for script in "$root"/dv/formal/*/prove.sh; do
  unit=$(basename "$(dirname "$script")")
  log="$out_root/$unit.log"
  start=$SECONDS
  bash "$script" "$out_root/$unit" 2>&1 | tee "$log"
  status=${PIPESTATUS[0]}
  unit_passed=$(grep -c '^PASS ' "$log")
  unit_failed=$(grep -c '^FAIL ' "$log")
  if [ "$status" -ne 0 ] && [ "$unit_failed" -eq 0 ]; then
    echo "FAIL  $unit: prove.sh exited with $status and reported no failed task"
    unit_failed=1
  fi
  if [ "$status" -eq 0 ] && [ "$unit_passed" -eq 0 ]; then
    echo "FAIL  $unit: prove.sh reported no task"
    unit_failed=1
  fi
  echo "$unit: $unit_passed passed, $unit_failed failed in $((SECONDS - start)) s"
  passed=$((passed + unit_passed))
  failed=$((failed + unit_failed))
done

echo "${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ]
