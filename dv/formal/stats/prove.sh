#!/usr/bin/env bash
# =============================================================================
# prove.sh : run the statistics path proofs
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(realpath -m "${1:-$root/build/formal/stats}")
source_dir=$out/src
export TMPDIR=/tmp

# Stage sources
rm -rf "$out"
mkdir -p "$source_dir"
cp "$root/rtl/common/cht_pkg.sv" \
  "$root/rtl/common/cht_ram_1rw.sv" \
  "$root/rtl/stats/cht_stats_lane.sv" \
  "$root/rtl/stats/cht_stats_path.sv" \
  "$root/dv/formal/stats/"*_props.sv \
  "$root/dv/formal/stats/"*.sby \
  "$source_dir/"

# Proofs
status=0
cd "$source_dir"
for job in "cht_stats_path.sby bmc_three" "cht_stats_path.sby bmc_two" \
  "cht_stats_path.sby reach_three" "cht_stats_path.sby reach_two"; do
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
