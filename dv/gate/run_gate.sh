#!/usr/bin/env bash
# =============================================================================
# run_gate.sh : record, gate-level replay and testbench replay stages
# =============================================================================
# Usage: run_gate.sh record|bench-rtl|bench-netlist|bench-verilator|replay-rtl|
#        replay-netlist|replay-verilator|replay-corrupt
# from the repository root, with GATE_DIR, GATE_SEED, GATE_NETLIST,
# GATE_CYCLES, GATE_FLOPS, GATE_CELLS, GATE_OPT, GATE_CXX, GATE_MEMORY_GB, FLOW_HOME and JOBS in
# the environment.

set -o errexit -o nounset -o pipefail

GATE_DIR=${GATE_DIR:-build/gate}
GATE_SEED=${GATE_SEED:-7}
GATE_CYCLES=${GATE_CYCLES:-0}
GATE_FLOPS=${GATE_FLOPS:-pdk}
GATE_CELLS=${GATE_CELLS:-functions}
GATE_OPT=${GATE_OPT:--O0}
GATE_CXX=${GATE_CXX:-g++}
GATE_MEMORY_GB=${GATE_MEMORY_GB:-8}
FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
JOBS=${JOBS:-2}
STDCELL_DIR=$FLOW_HOME/platforms/asap7/verilog/stdcell
LIBERTY_DIR=$FLOW_HOME/platforms/asap7/lib/NLDM
TEST_ARGS=(+test=gate_smoke "+seed=$GATE_SEED")

VERILATOR_FLAGS=(--binary --timing --assert --x-assign unique --x-initial unique
                 -Wno-fatal -Wno-lint -Wno-style --output-groups 0 -j "$JOBS"
                 -MAKEFLAGS OPT_FAST=-Og -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
                 +define+CHT_BUILD_SMALL)

# The netlist needs no assertions, and the cell models' specify blocks are
# ignored because the netlist runs at zero delay
NETLIST_FLAGS=(--cc --exe --main --timing --x-assign unique --x-initial unique
               -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -j "$JOBS")

fail() {
  echo "GATE FAILED: $*" >&2
  exit 1
}

# Wall-clock time of each line, for the simulator's speed
stamp() {
  local line
  while IFS= read -r line; do
    printf '%(%H:%M:%S)T %s\n' -1 "$line"
  done
}

# ---------------------------------------------------------------------------
# Verilator builds and runs
# ---------------------------------------------------------------------------

# Testbench file list with the gate test class ahead of the harness
testbench_list() {
  local list=$1
  shift
  mkdir -p "$(dirname "$list")"
  { sed 's#^dv/tb/tb_cht_tm.sv$#+incdir+dv/gate\ndv/gate/cht_tb_tests_gate.sv\n&#' dv/tb/tb.f
    printf '%s\n' "+define+CHT_TB_CLASS=cht_tb_tests_gate" "$@"; } > "$list"
}

verilate() {
  local directory=$1 list=$2 top=$3
  mkdir -p "$directory"
  echo "verilator $top from $list"
  verilator "${VERILATOR_FLAGS[@]}" -f "$list" --top-module "$top" -Mdir "$directory" -o sim \
    > "$directory/build.log" 2>&1 || fail "build of $top, see $directory/build.log"
}

# A testbench run passes on its closing line alone, with no error printed
run_testbench() {
  local directory=$1 log=$2
  shift 2
  local status=0
  "$directory/sim" +verilator+rand+reset+2 "${TEST_ARGS[@]}" "$@" > "$log" 2>&1 || status=$?
  grep -E "^gate|^traffic|^statistics|^scoreboard|^regulation|TEST" "$log" || true
  [[ $status -eq 0 ]] || fail "$log exits with $status"
  grep -qE "^TEST PASSED checks=[1-9]" "$log" || fail "$log has no passing line"
  ! grep -qE "%Error|%Fatal|Assertion failed|TEST FAILED" "$log" || fail "$log reports an error"
}

check_bench_log() {
  local log=$1 status=$2
  grep -E "gate bench|UNKNOWN|GATE BENCH|Elapsed|Maximum resident" "$log" | tail -n 30 || true
  [[ $status -eq 0 ]] || fail "$log exits with $status"
  grep -qE "^([0-9:]+ )?GATE BENCH PASSED" "$log" || fail "$log has no passing line"
  ! grep -qE "GATE BENCH FAILED|%Error|%Fatal" "$log" || fail "$log reports an error"
}

# ---------------------------------------------------------------------------
# Stages
# ---------------------------------------------------------------------------

record() {
  testbench_list "$GATE_DIR/record.f" dv/gate/cht_gate_recorder.sv
  verilate "$GATE_DIR/record" "$GATE_DIR/record.f" tb_cht_tm
  run_testbench "$GATE_DIR/record" "$GATE_DIR/record.log" \
    "+gate_record=$GATE_DIR/stimulus.txt" "+gate_widths=$GATE_DIR/cht_gate_widths.vh"
  [[ -s $GATE_DIR/stimulus.txt ]] || fail "no stimulus was recorded"
  echo "stimulus: $(grep -c '^[0-9]' "$GATE_DIR/stimulus.txt") lines in $GATE_DIR/stimulus.txt"
}

bench_rtl() {
  [[ -s $GATE_DIR/cht_gate_widths.vh ]] || fail "record the stimulus first"
  printf '%s\n' -f rtl/cht_tm.f +incdir+dv/gate "+incdir+$GATE_DIR" dv/gate/cht_gate_bench.v \
    > "$GATE_DIR/bench_rtl.f"
  verilate "$GATE_DIR/bench_rtl" "$GATE_DIR/bench_rtl.f" cht_gate_bench
  mkdir -p "$GATE_DIR/rtl"
  local status=0
  "$GATE_DIR/bench_rtl/sim" +verilator+rand+reset+2 "+gate_stimulus=$GATE_DIR/stimulus.txt" \
    "+gate_outputs=$GATE_DIR/rtl/outputs.txt" > "$GATE_DIR/rtl/bench.log" 2>&1 || status=$?
  check_bench_log "$GATE_DIR/rtl/bench.log" $status
}

bench_netlist() {
  local netlist=${GATE_NETLIST:-}
  [[ -n $netlist && -s $netlist ]] || fail "netlist '${netlist}' is missing, run make -C syn synth-small or set GATE_NETLIST"
  [[ -s $GATE_DIR/cht_gate_widths.vh ]] || fail "record the stimulus first"
  [[ -d $STDCELL_DIR ]] || fail "no cell models in $STDCELL_DIR"
  local out=$GATE_DIR/netlist
  mkdir -p "$out"
  local cells=("$STDCELL_DIR"/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE}_*.v)
  case $GATE_FLOPS in
    behavioral) python3 dv/gate/cht_gate_models.py "$netlist" "$out/models.v" ;;
    pdk)        python3 dv/gate/cht_gate_models.py --rams-only "$netlist" "$out/models.v"
                cells+=("$STDCELL_DIR"/asap7sc7p5t_SEQ_*.v) ;;
    *)          fail "GATE_FLOPS must be behavioral or pdk" ;;
  esac
  python3 dv/gate/cht_gate_probes.py "$netlist" "$out/cht_gate_netlist_probes.vh"
  echo "iverilog $netlist"
  /usr/bin/time -v iverilog -g2012 -DCHT_GATE_NETLIST -s cht_gate_bench -o "$out/bench.vvp" \
    -I dv/gate -I "$GATE_DIR" -I "$out" dv/gate/cht_gate_bench.v "$netlist" "$out/models.v" \
    "${cells[@]}" > "$out/compile.log" 2>&1 || fail "compile, see $out/compile.log"
  grep -E "Elapsed|Maximum resident" "$out/compile.log"
  local args=("+gate_stimulus=$GATE_DIR/stimulus.txt" "+gate_outputs=$out/outputs.txt")
  [[ $GATE_CYCLES -eq 0 ]] || args+=("+gate_cycles=$GATE_CYCLES")
  local status=0
  /usr/bin/time -v vvp -n "$out/bench.vvp" "${args[@]}" 2>&1 | stamp > "$out/bench.log" || status=$?
  if [[ $GATE_CYCLES -ne 0 ]]; then
    grep -E "gate bench|UNKNOWN|GATE BENCH|Elapsed|Maximum resident" "$out/bench.log" | tail -n 12
    fail "GATE_CYCLES=$GATE_CYCLES cuts the run short, so it is a speed measurement only"
  fi
  check_bench_log "$out/bench.log" $status
}

# The netlist in Verilator, from random state. Verilator runs no UDP, so the
# flip-flops take the behavioral models of cht_gate_models.py, and the RAM
# macros keep the project's models. The logic cells become assignments of
# their Liberty functions (functions), stay instances of the PDK's models
# (stdcell), or are flattened by Yosys with the Liberty functions (liberty).
# The first two keep the hierarchy, one file per module, and build the large
# modules as Verilator blocks.
flatten_liberty() {
  local netlist=$1 models=$2 flat=$3 script=${3%.v}.ys
  local libraries=("$LIBERTY_DIR"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz
                   "$LIBERTY_DIR"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
  {
    for library in "${libraries[@]}"; do
      [[ -s $library ]] || fail "no Liberty file $library"
      echo "read_liberty -ignore_miss_func $library"
    done
    echo "read_verilog -lib $models"
    echo "read_verilog $netlist"
    echo "hierarchy -check -top cht_tm"
    echo "setattr -mod -unset keep_hierarchy"
    echo "flatten -noscopeinfo"
    echo "opt_clean"
    echo "stat"
    echo "write_verilog -noattr $flat"
  } > "$script"
  echo "yosys flattens $netlist"
  /usr/bin/time -v prlimit --as=$((GATE_MEMORY_GB << 30)) yosys -q -l "${flat%.v}.log" "$script" \
    > "${flat%.v}_time.log" 2>&1 || fail "flattening, see ${flat%.v}.log"
  grep -E "Elapsed|Maximum resident" "${flat%.v}_time.log"
}

# Peak memory and time of one build step, in its own log
measured() {
  local log=$1
  shift
  local status=0
  /usr/bin/time -v prlimit --as=$((GATE_MEMORY_GB << 30)) "$@" > "$log" 2>&1 || status=$?
  grep -E "Elapsed|Maximum resident" "$log" || true
  return $status
}

bench_verilator() {
  local netlist=${GATE_NETLIST:-}
  [[ -n $netlist && -s $netlist ]] || fail "netlist '${netlist}' is missing, run make -C syn synth-small or set GATE_NETLIST"
  [[ -s $GATE_DIR/cht_gate_widths.vh ]] || fail "record the stimulus first"
  local out=$GATE_DIR/verilator
  rm -rf "$out/obj" "$out/modules"
  mkdir -p "$out"
  local sources flags=("${NETLIST_FLAGS[@]}")
  case $GATE_CELLS in
    functions)
      python3 dv/gate/cht_gate_models.py "$netlist" "$out/models.v"
      python3 dv/gate/cht_gate_cells.py "$netlist" "$out/cells.v" \
        "$LIBERTY_DIR"/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE}_RVT_SS_nldm_*.lib.gz
      python3 dv/gate/cht_gate_blocks.py "$out/cells.v" "$out/modules"
      rm "$out/cells.v"
      flags+=(--hierarchical -y "$out/modules" +libext+.v)
      sources=("$out/models.v") ;;
    stdcell)
      [[ -d $STDCELL_DIR ]] || fail "no cell models in $STDCELL_DIR"
      python3 dv/gate/cht_gate_models.py "$netlist" "$out/models.v"
      python3 dv/gate/cht_gate_blocks.py "$netlist" "$out/modules"
      flags+=(--hierarchical -y "$out/modules" +libext+.v)
      sources=("$out/models.v" "$STDCELL_DIR"/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE}_*.v) ;;
    liberty)
      python3 dv/gate/cht_gate_models.py --rams-only "$netlist" "$out/models.v"
      flatten_liberty "$netlist" "$out/models.v" "$out/flat.v"
      sources=("$out/flat.v" "$out/models.v") ;;
    *)
      fail "GATE_CELLS must be functions, stdcell or liberty" ;;
  esac
  python3 dv/gate/cht_gate_probes.py "$netlist" "$out/cht_gate_netlist_probes.vh"
  printf '%s\n' +define+CHT_GATE_NETLIST +incdir+dv/gate "+incdir+$GATE_DIR" "+incdir+$out" \
    dv/gate/cht_gate_bench.v "${sources[@]}" > "$out/bench.f"

  # Verilation and compilation run as separate steps, so that Verilator's
  # whole-netlist process has exited before the compiler starts
  echo "verilator $netlist with $GATE_CELLS cells"
  measured "$out/build.log" verilator "${flags[@]}" -f "$out/bench.f" \
    --top-module cht_gate_bench -Mdir "$out/obj" -o sim || fail "verilation, see $out/build.log"
  measured "$out/compile.log" make -C "$out/obj" -f Vcht_gate_bench.mk -j "$JOBS" \
    CXX="$GATE_CXX" LINK="$GATE_CXX" OPT_FAST="$GATE_OPT" OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
    || fail "compile, see $out/compile.log"

  local args=(+verilator+rand+reset+2 "+gate_stimulus=$GATE_DIR/stimulus.txt" "+gate_outputs=$out/outputs.txt")
  [[ $GATE_CYCLES -eq 0 ]] || args+=("+gate_cycles=$GATE_CYCLES")
  local status=0
  /usr/bin/time -v prlimit --as=$((GATE_MEMORY_GB << 30)) "$out/obj/sim" "${args[@]}" 2>&1 \
    | stamp > "$out/bench.log" || status=$?
  if [[ $GATE_CYCLES -ne 0 ]]; then
    grep -E "gate bench|GATE BENCH|Elapsed|Maximum resident" "$out/bench.log" | tail -n 12
    fail "GATE_CYCLES=$GATE_CYCLES cuts the run short, so it is a speed measurement only"
  fi
  check_bench_log "$out/bench.log" $status
}

replay() {
  local outputs=$1
  [[ -s $outputs ]] || fail "no output trace $outputs"
  testbench_list "$GATE_DIR/replay.f" dv/gate/cht_gate_replay.sv "+define+CHT_TB_DUT=cht_gate_replay"
  verilate "$GATE_DIR/replay" "$GATE_DIR/replay.f" tb_cht_tm
  run_testbench "$GATE_DIR/replay" "${outputs%.txt}_replay.log" \
    "+gate_stimulus=$GATE_DIR/stimulus.txt" "+gate_outputs=$outputs"
}

# The RTL trace with one output bit flipped for about 20 ns must fail the
# replay, or the replay could not tell a wrong netlist from a right one. Data
# bit 8 of each channel and the channel bit of the read request (the top bit
# of cht_rdreq_t, given as bit -1) are flipped in turn, on the lowest port
# that uses the output.
corrupt_trace() {
  local field=$1 valid=$2 bit=$3 corrupt=$4
  python3 - "$GATE_DIR/cht_gate_widths.vh" dv/gate/cht_gate_ports.svh \
    "$GATE_DIR/rtl/outputs.txt" "$corrupt" "$field" "$valid" "$bit" <<'PYTHON'
import re, sys
widths_path, ports_path, outputs_path, corrupt_path, field, valid, flip_bit = sys.argv[1:]
width = {name: int(value)
         for name, value in re.findall(r"CHT_GATE_W_(\w+) (\d+)", open(widths_path).read())}
ports = width["PORTS"]

# Field widths of the output list, which runs from the most significant bit
per_port = {"tvalid": 1, "tready": 1, "tlast": 1, "tuser": 1,
            "tdata": width["data"], "tkeep": width["keep"]}
def field_width(name):
    if re.fullmatch(r"[ms]_axis(_pre)?_t\w+", name):
        return ports * per_port[name.rsplit("_", 1)[1]]
    fixed = {"hold_request": ports, "local_time": width["time"], "prdata": width["pdata"],
             "rdreq": width["rdreq"], "discard": width["discard"]}
    if name in fixed:
        return fixed[name]
    if re.fullmatch(r"\w+_(valid|ready)|pready|pslverr|irq", name):
        return 1
    sys.exit(f"no width known for output {name}")

text = open(ports_path).read().replace("\\\n", " ")
names = re.search(r"`define CHT_GATE_OUTPUTS\s*\{([^}]*)\}", text).group(1).split(",")
names = [name.strip() for name in names]
offset, low = width["PROBES"], {}
for name in reversed(names):
    low[name] = offset
    offset += field_width(name)
if offset != width["PROBES"] + width["OUTPUTS"]:
    sys.exit(f"output fields add up to {offset - width['PROBES']} bits, not {width['OUTPUTS']}")
lanes = field_width(valid)
lane_width = field_width(field) // lanes

lines = open(outputs_path).read().splitlines()
samples = [(number, int(line.split()[0]), int(line.split()[1], 16))
           for number, line in enumerate(lines) if re.fullmatch(r"\d+ [0-9a-f]+", line)]

# A fresh word is one that the valid newly qualifies. The flips start at the
# middle fresh word of the lowest busy lane and last until the next fresh word
# has replaced it, so at least one corrupted word is accepted even where the
# receiver stalls for longer than the 20 ns window.
def lane_state(value, lane):
    return (value >> (low[valid] + lane) & 1,
            value >> (low[field] + lane * lane_width) & ((1 << lane_width) - 1))
def fresh(before, value, lane):
    valid_before, word_before = lane_state(before, lane)
    valid_now, word_now = lane_state(value, lane)
    return valid_now == 1 and (valid_before == 0 or word_now != word_before)
pairs = list(zip(samples, samples[1:]))
for lane in range(lanes):
    fresh_words = [index for index, (before, sample) in enumerate(pairs)
                   if fresh(before[2], sample[2], lane)]
    if fresh_words:
        break
else:
    sys.exit(f"no {valid} in the trace")
lane_bit = int(flip_bit) % lane_width
flip = 1 << (low[field] + lane * lane_width + lane_bit)
start, seen, flipped = None, 0, 0
for before, (number, at, value) in pairs[fresh_words[len(fresh_words) // 2]:]:
    if fresh(before[2], value, lane):
        seen += 1
        start = at if start is None else start
    if not lane_state(value, lane)[0]:
        continue
    if at > start + 20000 and seen > 1:
        break
    digits = lines[number].split()[1]
    lines[number] = f"{at} {value ^ flip:0{len(digits)}x}"
    flipped += 1
open(corrupt_path, "w").write("\n".join(lines) + "\n")
print(f"flipped bit {lane_bit} of {field} lane {lane} in {flipped} lines from {start} ps")
PYTHON
}

replay_corrupt() {
  local outputs=$GATE_DIR/rtl/outputs.txt
  [[ -s $outputs ]] || fail "no output trace $outputs"
  local corruption
  for corruption in "m_axis_tdata m_axis_tvalid 8" "m_axis_pre_tdata m_axis_pre_tvalid 8" \
                    "rdreq rdreq_valid -1"; do
    local words=($corruption)
    local corrupt=$GATE_DIR/rtl/corrupt_${words[0]}.txt log=$GATE_DIR/rtl/corrupt_${words[0]}_replay.log
    local status=0
    corrupt_trace "${words[@]}" "$corrupt" || fail "no corrupted trace of ${words[0]}"
    "$GATE_DIR/replay/sim" +verilator+rand+reset+2 "${TEST_ARGS[@]}" \
      "+gate_stimulus=$GATE_DIR/stimulus.txt" "+gate_outputs=$corrupt" > "$log" 2>&1 || status=$?
    grep -m 1 "TEST FAILED" "$log" || true
    if [[ $status -eq 0 ]] && grep -qE "^TEST PASSED" "$log"; then
      fail "the replay passes a trace with ${words[0]} corrupted, see $log"
    fi
    echo "the trace with ${words[0]} corrupted fails the replay as it must"
  done
}

case ${1:-} in
  record)           record ;;
  bench-rtl)        bench_rtl ;;
  bench-netlist)    bench_netlist ;;
  bench-verilator)  bench_verilator ;;
  replay-rtl)       replay "$GATE_DIR/rtl/outputs.txt" ;;
  replay-netlist)   replay "$GATE_DIR/netlist/outputs.txt" ;;
  replay-verilator) replay "$GATE_DIR/verilator/outputs.txt" ;;
  replay-corrupt)   replay_corrupt ;;
  *)                fail "unknown stage '${1:-}'" ;;
esac
