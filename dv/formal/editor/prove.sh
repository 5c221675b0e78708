#!/usr/bin/env bash
# =============================================================================
# prove.sh : run the editor tag stage proofs
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(realpath -m "${1:-$root/build/formal/editor}")
source_dir=$out/src
export TMPDIR=/tmp

# Stage sources
rm -rf "$out"
mkdir -p "$source_dir"
cp "$root/rtl/common/cht_pkg.sv" \
  "$root/rtl/editor/cht_editor_pkg.sv" \
  "$root/rtl/editor/cht_editor_tag.sv" \
  "$root/dv/formal/editor/"*.sv \
  "$root/dv/formal/editor/"*.sby \
  "$source_dir/"

# Proofs
status=0
cd "$source_dir"
for job in "cht_editor_tag.sby pdr" "cht_editor_tag.sby induction" \
  "cht_editor_tag.sby reach"; do
  set -- $job
  if sby -f --prefix "$out/${1%.sby}" "$1" "$2" > "$out/${1%.sby}_$2.log" 2>&1; then
    echo "PASS  $1 $2"
  else
    echo "FAIL  $1 $2 (see $out/${1%.sby}_$2.log)"
    status=1
  fi
done
exit $status
