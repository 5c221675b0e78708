#!/usr/bin/env bash
# =============================================================================
# prove.sh : run the register file proofs
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(realpath -m "${1:-$root/build/formal/regs}")
source_dir=$out/src
export TMPDIR=/tmp

# Stage sources
rm -rf "$out"
mkdir -p "$source_dir"
cp "$root/rtl/common/cht_pkg.sv" \
  "$root/rtl/regs/cht_regs_swap.sv" \
  "$root/rtl/regs/cht_regs_counters.sv" \
  "$root/rtl/regs/cht_regs_core.sv" \
  "$root/dv/formal/regs/"*_props.sv \
  "$root/dv/formal/regs/"*.sby \
  "$source_dir/"

# Proofs
# A job marked known must end in a counterexample. It prints KNOWN and does
# not fail the run, but an error, a time-out or a pass is a failure, so the
# listed case is looked at again once the design changes.
status=0
cd "$source_dir"
for job in "cht_regs_swap.sby pdr" "cht_regs_swap.sby reach" \
  "cht_regs_swap_bound.sby pdr" "cht_regs_swap_bound.sby reach" \
  "cht_regs_swap_bound.sby drain_pdr" "cht_regs_swap_bound.sby drain_reach" \
  "cht_regs_swap_bound.sby stuck_reach" \
  "cht_regs_bank.sby pdr" "cht_regs_bank.sby reach" \
  "cht_regs_bank.sby across_swaps" \
  "cht_regs_counters.sby prove" "cht_regs_counters.sby reach"; do
  set -- $job
  start=$SECONDS
  log="$out/${1%.sby}_$2.log"
  sby -f --prefix "$out/${1%.sby}" "$1" "$2" > "$log" 2>&1 || true
  if [ "${3:-}" = known ]; then
    if grep -q 'DONE (FAIL, rc=2)' "$log" && grep -q 'failed assertion' "$log"; then
      step=$(grep -o 'failed assertion .* step [0-9]*' "$log" | head -1 | grep -o '[0-9]*$' || true)
      echo "KNOWN $1 $2 (counterexample at step $step, see $log)"
    else
      echo "FAIL  $1 $2 (listed as known, no counterexample, see $log)"
      status=1
    fi
  elif grep -q 'DONE (PASS, rc=0)' "$log"; then
    echo "PASS  $1 $2 ($((SECONDS - start)) s)"
  else
    echo "FAIL  $1 $2 (see $log)"
    status=1
  fi
done
exit $status
