#!/usr/bin/env bash
# Top-level case on the synthesized netlist

set -u

usage() {
  cat <<'EOF'
usage: syn/gls/run_top.sh netlist build_folder [case]

Runs one top-level case (default r2_min_size_three_level) on the synthesized
netlist of dof_top with the SRAM macro models and the ASAP7 cell models, under
Verilator, and compares every record with the model.

The netlist should keep its larger modules (SYNTH_HIERARCHICAL), which are
built as Verilator libraries one at a time. Identical copies of a module are
built once.

Environment: GLS_JOBS (C++ build jobs, default 2), GLS_TIMEOUT (seconds for
the run, default 7200), GLS_BUILD_TIMEOUT (seconds for each block and for the
testbench build, default 3600), GLS_CFLAGS (C++ optimization, default -O0),
GLS_SEED (seed of the random initial state, default 1), GLS_BLOCK_CELLS (standard cells of its own that make a module a
block, default 10000), FLOW_HOME (the OpenROAD flow, for the cell models).
EOF
}

[ $# -ge 2 ] || { usage; exit 2; }
cd "$(dirname "$0")/../.." || exit 2

netlist=$1
build=$2
case_name=${3:-r2_min_size_three_level}
jobs=${GLS_JOBS:-2}
time_limit=${GLS_TIMEOUT:-7200}
build_limit=${GLS_BUILD_TIMEOUT:-3600}
cflags=${GLS_CFLAGS:--O0}
seed=${GLS_SEED:-1}
block_cells=${GLS_BLOCK_CELLS:-10000}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

# Add user and system seconds of a /usr/bin/time -v report
processor_time() {
  awk '/(User|System) time \(seconds\)/ {sum += $NF} END {printf "%d", sum + 0.5}' "$1"
}

# Report a failure that leaves no case summary
fail() {
  echo "gls-top: FAIL, $1"
  echo "0 passed, 1 failed"
  exit 1
}

mkdir -p "$build"
[ -s "$netlist" ] || fail "no netlist at $netlist"
ls "$cells"/*RVT*.v > /dev/null 2>&1 || fail "no cell models in $cells"

# Write the case from the reference model
echo "gls-top: writing case $case_name"
python3 dv/model/gen_cases.py "$build/cases" "$case_name" > "$build/cases.log" 2>&1 ||
  { cat "$build/cases.log"; fail "case generator failed"; }
source_case=$build/cases/$case_name
[ -f "$source_case/scenario.txt" ] || fail "no case named $case_name"

# Drop the scenario lines that need the design probes
# The netlist has no pass, read command or bank interfaces, so pass sequences, pass lengths and
# waits for a pass or a tile read cannot be observed.
gate_case=$build/case/$case_name
rm -rf "$gate_case"
mkdir -p "$gate_case"
cp "$source_case"/* "$gate_case"/
awk -v kept="$gate_case/scenario.txt" '$1 ~ /^(PASSES|PASS_CYCLES|WAIT_PASS|WAIT_TILE_READ)$/ {
  print "gls-top: dropped line " FNR ": " $0; next} {print > kept}' "$source_case/scenario.txt"
checks=$(grep -c '^CHECK ' "$gate_case/scenario.txt")
[ "$checks" -gt 0 ] || fail "case $case_name compares no records"

# Split the netlist into one file per module
echo "gls-top: splitting $netlist"
python3 syn/gls/split_netlist.py "$netlist" "$build/netlist" --min-cells "$block_cells" ||
  fail "cannot split $netlist"
[ -s "$build/netlist/blocks.txt" ] || fail "the split found no block"

# Check that every flop of the netlist has a model in dof_gls_flops.v
flops=syn/gls/dof_gls_flops.v
for cell in $(grep -ohE '^\s+\w+_ASAP7_75t_R\s' "$build/netlist"/*.v | sort -u); do
  if grep -qE "^module $cell\b" "$cells"/*SEQ*RVT*.v && ! grep -qE "^module $cell\b" "$flops"; then
    fail "the netlist uses $cell, which has no model in $flops"
  fi
done

# Build every large module as a library of its own, innermost first
# One Verilator process for the whole netlist would need some 20 GB. Each block is verilated from
# its own file, finding smaller modules in the netlist folder and the blocks inside it through
# their wrappers, so no process holds more than one block. The flops come from dof_gls_flops.v
# instead of the UDP models of the library. The C++ is compiled without optimization by default,
# which builds a block of the SOR cascade in half the time and runs it about half as fast.
models=()
for model in "$cells"/*RVT*.v "$flops" syn/ram/model/*.v; do
  case $model in
    *SEQ*) ;;
    *) models+=(-v "$model") ;;
  esac
done
wrappers=()
archives=()
started=$(date +%s)
peak=0
processor=0
count=$(wc -l < "$build/netlist/blocks.txt")
index=0
rm -rf "$build/blocks" "$build/obj"
mkdir -p "$build/blocks"
while read -r block; do
  index=$((index + 1))
  echo "gls-top: building block $index of $count, $block"
  if ! /usr/bin/time -v -o "$build/blocks/$block.time" timeout "$build_limit" verilator --cc --build -j "$jobs" \
      --lib-create "$block" --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
      --top-module "$block" "$build/netlist/$block.v" -y "$build/netlist" "${wrappers[@]}" \
      "${models[@]}" -Mdir "$build/blocks/$block" -CFLAGS "$cflags" > "$build/blocks/$block.log" 2>&1; then
    grep -E '^%Error' "$build/blocks/$block.log" | head -n 20
    grep -q 'Exit status: 124' "$build/blocks/$block.time" && fail "block $block timed out after $build_limit s"
    fail "block $block failed to build, see $build/blocks/$block.log"
  fi
  renamed=$(grep -oE '__SYM__\w+' "$build/blocks/$block/$block.sv" | sort -u | tr '\n' ' ')
  [ -z "$renamed" ] || fail "Verilator renamed ports of $block ($renamed), add them to split_netlist.py"
  memory=$(awk '/Maximum resident/ {print $NF}' "$build/blocks/$block.time")
  [ "$memory" -gt "$peak" ] && peak=$memory
  seconds=$(processor_time "$build/blocks/$block.time")
  processor=$((processor + seconds))
  awk -v kb="$memory" -v seconds="$seconds" '/Elapsed \(wall clock\)/ {time = $NF}
    END {printf "gls-top: block built in %s, processor %d s, peak memory %.1f GB\n", time, seconds, kb / 1048576}' \
    "$build/blocks/$block.time"
  wrappers+=("$build/blocks/$block/$block.sv")
  archives=("$(realpath "$build/blocks/$block/lib$block.a")" "${archives[@]}")
done < "$build/netlist/blocks.txt"

# Build the testbench around the rest of the netlist and the blocks
# The design's own file lists are replaced by the netlist, so the checkers bound inside the units
# (rtl/dof_chk.f) are left out. The port checkers of dv/tb/dof_tb.f are kept.
echo "gls-top: building the testbench"
if ! /usr/bin/time -v -o "$build/build.time" timeout "$build_limit" verilator --binary --timing --assert \
    --x-initial unique --x-assign unique --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
    -j "$jobs" -CFLAGS "$cflags" --top-module dof_tb -Mdir "$build/obj" -o dof_tb_gls \
    rtl/pkg/dof_pkg.sv rtl/if/*.sv dv/tb/dof_tb_gls_shell.sv -y "$build/netlist" "${wrappers[@]}" \
    "${models[@]}" -f dv/tb/dof_tb.f "${archives[@]}" > "$build/build.log" 2>&1; then
  grep -E '^%Error|error:' "$build/build.log" | head -n 20
  grep -q 'Exit status: 124' "$build/build.time" && fail "testbench build timed out after $build_limit s"
  fail "build failed, see $build/build.log"
fi
memory=$(awk '/Maximum resident/ {print $NF}' "$build/build.time")
[ "$memory" -gt "$peak" ] && peak=$memory
processor=$((processor + $(processor_time "$build/build.time")))
echo "gls-top: built in $(($(date +%s) - started)) s, processor $processor s, peak memory" \
  "$(awk -v kb="$peak" 'BEGIN {printf "%.1f GB", kb / 1048576}')"

# Run the case
echo "gls-top: running $case_name, time limit $time_limit s"
started=$(date +%s)
/usr/bin/time -v -o "$build/run.time" timeout "$time_limit" "$build/obj/dof_tb_gls" \
  +case="$gate_case" +verilator+rand+reset+2 +verilator+seed+"$seed" 2>&1 | tee "$build/run.log" |
  grep --line-buffered -E 'FAIL|PASS (CHECK|WAIT|NOWRITE)|line [0-9]+: (WAIT|CHECK|END)|running line'
status=${PIPESTATUS[0]}
elapsed=$(($(date +%s) - started))
[ "$status" -eq 124 ] && fail "$case_name timed out after $time_limit s"

# Summarize
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" | tail -n 1)
cycles=$(grep -E '^\[[0-9]+\] line [0-9]+: END' "$build/run.log" | sed -E 's/^\[([0-9]+)\].*/\1/')
records=$(grep -E 'PASS CHECK .*: 0 of [0-9]+ records mismatch' "$build/run.log" |
  awk '{sum += $(NF - 2)} END {print sum + 0}')
checked=$(grep -cE 'PASS CHECK .*: 0 of [0-9]+ records mismatch' "$build/run.log")
memory=$(awk '/Maximum resident/ {if ($NF < 1048576) printf "%d MB", $NF / 1024; else printf "%.1f GB", $NF / 1048576}' \
  "$build/run.time" 2> /dev/null)
seconds=$(processor_time "$build/run.time" 2> /dev/null)
echo "gls-top: case $case_name, ${cycles:-unknown} cycles, $elapsed s, processor ${seconds:-unknown} s," \
  "peak memory ${memory:-unknown}," \
  "${records:-0} records equal to the model in $checks CHECK lines"
if [ -n "$summary" ] && [ "$(echo "$summary" | awk '{print $3}')" = 0 ] && [ "$status" -eq 0 ] &&
  [ "$checked" -eq "$checks" ]; then
  echo "gls-top: PASS"
  echo "$summary"
  exit 0
fi
[ "$checked" -eq "$checks" ] || echo "gls-top: $checked of $checks CHECK lines passed"
echo "gls-top: FAIL, exit status $status, see $build/run.log"
echo "$summary" | awk '{passed = $1; failed = $3} END {if (failed == 0) failed = 1
  print passed + 0 " passed, " failed + 0 " failed"}'
exit 1
