#!/usr/bin/env bash
# =============================================================================
# prove.sh : run the queue manager proofs
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(realpath -m "${1:-$root/build/formal/qm}")
source_dir=$out/src
export TMPDIR=/tmp

# Stage sources
rm -rf "$out"
mkdir -p "$source_dir"
cp "$root/rtl/common/cht_pkg.sv" \
  "$root/rtl/common/cht_ram_1r1w.sv" \
  "$root/rtl/common/cht_ram_1rw.sv" \
  "$root/rtl/qm/cht_qm_shaper.sv" \
  "$root/rtl/qm/cht_qm_txq_link.sv" \
  "$root/rtl/qm/cht_qm_txq.sv" \
  "$root/dv/formal/qm/"*_props.sv \
  "$root/dv/formal/qm/"*.sby \
  "$source_dir/"

# Proofs
status=0
cd "$source_dir"
for job in "cht_qm_shaper.sby pdr" "cht_qm_shaper.sby reach" \
  "cht_qm_shaper.sby bmc" "cht_qm_shaper.sby reach_deep" \
  "cht_qm_txq.sby bmc" "cht_qm_txq.sby reach"; do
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
