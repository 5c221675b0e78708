#!/usr/bin/env bash
# =============================================================================
# prove.sh : run the shared FIFO, skid buffer and arbiter proofs
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(realpath -m "${1:-$root/build/formal/common}")
source_dir=$out/src
export TMPDIR=/tmp

# Stage sources
rm -rf "$out"
mkdir -p "$source_dir"
cp "$root/rtl/common/cht_fifo.sv" \
  "$root/rtl/common/cht_rr_arb.sv" \
  "$root/rtl/common/cht_skid.sv" \
  "$root/dv/formal/common/"*_props.sv \
  "$root/dv/formal/common/"*.sby \
  "$source_dir/"

# Proofs
status=0
cd "$source_dir"
for job in "cht_fifo.sby pdr" "cht_fifo.sby reach" "cht_skid.sby pdr" \
  "cht_skid.sby reach" "cht_rr_arb.sby pdr" "cht_rr_arb.sby reach"; do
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
