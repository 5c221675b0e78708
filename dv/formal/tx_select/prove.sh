#!/usr/bin/env bash
# =============================================================================
# prove.sh : run the transmission selection proofs
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(realpath -m "${1:-$root/build/formal/tx_select}")
source_dir=$out/src
export TMPDIR=/tmp

# Stage sources
rm -rf "$out"
mkdir -p "$source_dir"
cp "$root/rtl/common/cht_pkg.sv" \
  "$root/rtl/tx_select/cht_tx_select_pkg.sv" \
  "$root/rtl/tx_select/cht_tx_select_gate.sv" \
  "$root/rtl/tx_select/cht_tx_select_shaper.sv" \
  "$root/rtl/tx_select/cht_tx_select_port.sv" \
  "$root/dv/formal/tx_select/"*_props.sv \
  "$root/dv/formal/tx_select/"*.sby \
  "$source_dir/"

# Proofs
status=0
cd "$source_dir"
for job in "cht_tx_select_flight.sby induction" "cht_tx_select_flight.sby reach"; do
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
