#!/usr/bin/env bash
# =============================================================================
# faults.sh : run the flight proof on copies with deliberate faults
# =============================================================================
# Each fault is a deliberate test bug applied to a copy of
# cht_tx_select_port.sv under the output folder, never to the design. A fault
# counts as caught only when the bounded check ends in a failed assertion.
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(realpath -m "${1:-$root/build/formal/tx_select_faults}")
export TMPDIR=/tmp

# Faults as name, text in the design, its replacement, and an assertion left
# out of the copy of the proof so that a weaker one is seen to fail as well
exact_rule="      assert (blocked == (expected_flights[!own_channel] != '0));
"
faults=(
  "count_kept"
  "class_flights[class_index] + flight_t'(arrived)
            - flight_t'(left);"
  "class_flights[class_index] + flight_t'(arrived);"
  ""

  "channel_not_kept"
  "        if (arrived) class_channel[class_index] <= dequeue_channel;
"
  ""
  ""

  "channel_not_kept_home"
  "        if (arrived) class_channel[class_index] <= dequeue_channel;
"
  ""
  "$exact_rule"

  "never_blocked"
  "blocked[class_index] = class_flights[class_index] != '0
          && class_channel[class_index] != preemptable[class_index];"
  "blocked[class_index] = 1'b0;"
  ""

  "never_blocked_offer"
  "blocked[class_index] = class_flights[class_index] != '0
          && class_channel[class_index] != preemptable[class_index];"
  "blocked[class_index] = 1'b0;"
  "$exact_rule"

  "channel_wait"
  "blocked[class_index] = class_flights[class_index] != '0
          && class_channel[class_index] != preemptable[class_index];"
  "blocked[class_index] = flight_tail[!preemptable[class_index]]
          != flight_head[!preemptable[class_index]];"
  ""

  "channel_wait_progress"
  "blocked[class_index] = class_flights[class_index] != '0
          && class_channel[class_index] != preemptable[class_index];"
  "blocked[class_index] = flight_tail[!preemptable[class_index]]
          != flight_head[!preemptable[class_index]];"
  "$exact_rule"

  "tail_any_channel"
  "if (accepted && dequeue_channel == 1'(channel)) begin
          flight_tail[channel]"
  "if (accepted) begin
          flight_tail[channel]"
  ""

  "slot_ahead"
  "assign flight_slot = flight_tail[dequeue_channel][FLIGHT_INDEX_W-1:0];"
  "assign flight_slot = flight_tail[dequeue_channel][FLIGHT_INDEX_W-1:0] + 1'b1;"
  ""

  "sent_from_tail"
  "flight_class[channel][flight_head[channel][FLIGHT_INDEX_W-1:0]];"
  "flight_class[channel][flight_tail[channel][FLIGHT_INDEX_W-1:0] - 1'b1];"
  ""
)

rm -rf "$out"
status=0
for ((index = 0; index < ${#faults[@]}; index += 4)); do
  name=${faults[index]}
  source_dir=$out/$name/src
  mkdir -p "$source_dir"
  cp "$root/rtl/common/cht_pkg.sv" \
    "$root/rtl/tx_select/cht_tx_select_pkg.sv" \
    "$root/rtl/tx_select/cht_tx_select_gate.sv" \
    "$root/rtl/tx_select/cht_tx_select_shaper.sv" \
    "$root/rtl/tx_select/cht_tx_select_port.sv" \
    "$root/dv/formal/tx_select/"*_props.sv \
    "$root/dv/formal/tx_select/"*.sby \
    "$source_dir/"

  # Apply the fault and leave out the assertion, each text found exactly once
  if ! python3 - "$source_dir" "${faults[index + 1]}" "${faults[index + 2]}" \
    "${faults[index + 3]}" <<'PY'; then
import sys
folder, old, new, dropped = sys.argv[1:5]
edits = [("cht_tx_select_port.sv", old, new)]
if dropped:
    edits.append(("cht_tx_select_flight_props.sv", dropped, ""))
for name, before, after in edits:
    path = folder + "/" + name
    text = open(path).read()
    if text.count(before) != 1:
        sys.exit(1)
    open(path, "w").write(text.replace(before, after))
PY
    echo "FAIL  $name: fault or dropped assertion not found exactly once"
    status=1
    continue
  fi

  log=$out/$name.log
  (cd "$source_dir" && sby -f --prefix "$out/$name/flight" cht_tx_select_flight.sby bmc > "$log" 2>&1) || true
  if grep -q 'DONE (FAIL, rc=2)' "$log" && grep -q 'failed assertion' "$log"; then
    step=$(grep -o 'failed assertion .* step [0-9]*' "$log" | head -1 | grep -o '[0-9]*$')
    for line in $(grep -o 'Assert failed in [^ ]*: [^ ]*' "$log" | sed 's/.*sv:\([0-9]*\)\..*/\1/' |
      sort -nu); do
      check=$(sed -n "${line}p" "$source_dir/cht_tx_select_flight_props.sv" | sed 's/^ *//')
      echo "CAUGHT $name at step $step: $check"
    done
  else
    echo "FAIL  $name: no counterexample (see $log)"
    status=1
  fi
done
exit $status
