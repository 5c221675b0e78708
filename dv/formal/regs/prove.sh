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
cp "$root/rtl/regs/cht_regs_swap.sv" \
  "$root/dv/formal/regs/"*_props.sv \
  "$root/dv/formal/regs/"*.sby \
  "$source_dir/"

# Proofs
status=0
cd "$source_dir"
for job in "cht_regs_swap.sby pdr" "cht_regs_swap.sby reach"; do
  set -- $job
  start=$SECONDS
  log="$out/${1%.sby}_$2.log"
  if sby -f --prefix "$out/${1%.sby}" "$1" "$2" > "$log" 2>&1 &&
    grep -q 'DONE (PASS, rc=0)' "$log"; then
    echo "PASS  $1 $2 ($((SECONDS - start)) s)"
  else
    echo "FAIL  $1 $2 (see $log)"
    status=1
  fi
done
exit $status
