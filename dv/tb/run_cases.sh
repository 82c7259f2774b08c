#!/usr/bin/env bash
# Run the top-level testbench over case folders

set -u

usage() {
  cat <<'EOF'
usage: dv/tb/run_cases.sh [options] [case folder or folder of cases ...]

Builds the top-level testbench once and runs every case folder (a folder holding
scenario.txt), several at a time. Without arguments it runs every case under build/cases.

  --no-build        use the simulator already built
  --build-only      build and stop
  --run-known       also run the cases listed in dv/tb/known_issues.txt (reported, never counted)

Environment: TB_BUILD (build folder, default build/tb), TB_JOBS (parallel runs, default the
number of cores), TB_SEED (simulator seed, default 1), TB_WATCHDOG (cycles, default from the
testbench), TB_DESIGN (design sources, default -f rtl/dof_top.f -f rtl/dof_chk.f), TB_LOGS
(folder of the logs and verdicts, default TB_BUILD/logs; runs that share a simulator at the same
time need their own),
TB_RESULTS (folder that receives one "passed failed" .result file per case), TB_KNOWN (list of
known issues, default dv/tb/known_issues.txt), TB_STOP_ON_FAIL (1: start no further case once a
case has failed; the cases left out count as failed).
EOF
}

cd "$(dirname "$0")/../.." || exit 2

build_dir=${TB_BUILD:-build/tb}
log_dir=${TB_LOGS:-$build_dir/logs}
jobs=${TB_JOBS:-$(nproc)}
seed=${TB_SEED:-1}
design=${TB_DESIGN:--f rtl/dof_top.f -f rtl/dof_chk.f}
results=${TB_RESULTS:-}
known_file=${TB_KNOWN:-dv/tb/known_issues.txt}
stop_on_fail=${TB_STOP_ON_FAIL:-0}
do_build=1
do_run=1
run_known=0
targets=()

while [ $# -gt 0 ]; do
  case "$1" in
    --no-build) do_build=0 ;;
    --build-only) do_run=0 ;;
    --run-known) run_known=1 ;;
    -h | --help) usage; exit 0 ;;
    -*) usage; exit 2 ;;
    *) targets+=("$1") ;;
  esac
  shift
done
[ ${#targets[@]} -eq 0 ] && targets=(build/cases)

sim=$build_dir/obj/dof_tb_sim
mkdir -p "$log_dir"

# Build the simulator
if [ $do_build -eq 1 ]; then
  echo "tb: building $sim"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert --x-initial unique --x-assign unique \
      --timescale 1ns/1ps -Wno-fatal -j "$jobs" -CFLAGS -O2 \
      --top-module dof_tb -Mdir "$build_dir/obj" -o dof_tb_sim \
      $design -f dv/tb/dof_tb.f rtl/lint_waivers.vlt > "$build_dir/build.log" 2>&1; then
    tail -n 40 "$build_dir/build.log"
    echo "tb: build failed, see $build_dir/build.log"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi
[ $do_run -eq 0 ] && exit 0

# Collect case folders
cases=()
for target in "${targets[@]}"; do
  if [ -f "$target/scenario.txt" ]; then
    cases+=("$target")
  else
    for folder in "$target"/*/; do
      [ -f "$folder/scenario.txt" ] && cases+=("${folder%/}")
    done
  fi
done
if [ ${#cases[@]} -eq 0 ]; then
  echo "tb: no case folders found in ${targets[*]}"
  echo "0 passed, 1 failed"
  exit 1
fi

known_reason() {
  [ -f "$known_file" ] || return 1
  awk -v name="$1" '$1 == name {$1 = ""; sub(/^ +/, ""); print; found = 1} END {exit !found}' \
    "$known_file"
}

# Run one case and print its line; the verdict goes to a .verdict file
run_case() {
  local folder=$1 name log verdict summary measures started elapsed extra=()
  name=$(basename "$folder")
  log=$log_dir/$name.log
  [ -n "${TB_WATCHDOG:-}" ] && extra+=("+watchdog=$TB_WATCHDOG")
  started=$(date +%s)
  "$sim" +case="$folder" +verilator+rand+reset+2 +verilator+seed+"$seed" "${extra[@]}" \
    > "$log" 2>&1
  local status=$?
  elapsed=$(($(date +%s) - started))
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [ -n "$summary" ] && [ "$(echo "$summary" | awk '{print $3}')" = 0 ] && [ $status -eq 0 ]; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  [ -z "$summary" ] && summary="no summary, exit status $status"
  measures=$(grep -E '^MEASURE ' "$log" | sed 's/^MEASURE //' | paste -sd ';' -)
  [ "${KNOWN:-0}" = 1 ] && verdict="KNOWN ($verdict)"
  printf '%-32s %s  %s  %ss%s\n' "$name" "$verdict" "$summary" "$elapsed" \
    "${measures:+  [$measures]}"
  echo "$verdict" > "$log_dir/$name.verdict"
  if [ -n "$results" ] && [ "${KNOWN:-0}" = 0 ]; then
    awk -v status=$status '/^[0-9]+ passed, [0-9]+ failed$/ {p = $1; f = $3; seen = 1}
      END {if (!seen || (status != 0 && f == 0)) f++; print p + 0, f + 0}' "$log" \
      > "$results/$name.result"
  fi
}

[ -n "$results" ] && mkdir -p "$results" && rm -f "$results"/*.result

# Run the cases, several at a time
echo "tb: running ${#cases[@]} cases, $jobs at a time"
runnable=()
known_count=0
running=0
rm -f "$log_dir"/*.verdict
stopped=0
for folder in "${cases[@]}"; do
  name=$(basename "$folder")
  rm -f "$log_dir/$name.verdict"
  # Leave out the rest once a case has failed, when asked to
  if [ "$stop_on_fail" = 1 ] && grep -qsx FAIL "$log_dir"/*.verdict; then
    [ $stopped -eq 0 ] && echo "tb: a case failed, the remaining cases are not run"
    stopped=1
    runnable+=("$folder")
    continue
  fi
  known=0
  if reason=$(known_reason "$name"); then
    known=1
    known_count=$((known_count + 1))
    if [ $run_known -eq 0 ]; then
      printf '%-32s KNOWN  %s\n' "$name" "$reason"
      continue
    fi
  else
    runnable+=("$folder")
  fi
  KNOWN=$known run_case "$folder" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Summarize
passed=0
failed=0
for folder in "${runnable[@]}"; do
  name=$(basename "$folder")
  if [ "$(cat "$log_dir/$name.verdict" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "tb: $known_count known issues not counted, logs in $log_dir"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
