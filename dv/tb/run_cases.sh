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
(folder of the logs and verdicts, default TB_BUILD/logs; two runs of the same case at the same
time need their own), TB_RESULTS (folder that receives one "passed failed" .result file per
case), TB_KNOWN (list of known issues, default dv/tb/known_issues.txt), TB_KNOWN_CHECKS (checks
that a known case may fail, default PASS_CYCLES), TB_STOP_ON_FAIL (1: start no further case
once a case of this run has failed; the cases left out count as failed), TB_CASE_TIMEOUT
(wall-clock seconds per case, default 3600; a case that runs longer is stopped and fails),
TB_COV_DATA (build with line, branch and user coverage, and write each case's data to
top-<case>.dat in this folder), TB_COV_DONE (file written once every case run has left its
coverage data).

Started from make, the build and the runs take their job slots from make's job server, so
make -j N bounds them together with every other recipe.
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
known_checks=${TB_KNOWN_CHECKS:-PASS_CYCLES}
stop_on_fail=${TB_STOP_ON_FAIL:-0}
case_timeout=${TB_CASE_TIMEOUT:-3600}
cov_data=${TB_COV_DATA:-}
cov_done=${TB_COV_DONE:-}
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

source "$(dirname "$0")/job_slots.sh"

# Build the simulator
# Under a job server Verilator's own make joins it, so no -j is given. The C++ files are grouped
# into TB_JOBS files of each kind either way, because without -j Verilator would compile every one
# of them alone, each with the whole model header. The flags shared with the unit tests come from
# dv/sim_flags.f.
if [ $do_build -eq 1 ]; then
  echo "tb: building $sim${cov_data:+ with coverage}"
  build_jobs=(-j "$jobs" --output-groups "$jobs")
  [ -n "$token_in" ] && build_jobs=(--output-groups "$jobs")
  coverage_flags=()
  [ -n "$cov_data" ] && coverage_flags=(-f dv/cov_flags.f)
  # shellcheck disable=SC2086
  if ! verilator -f dv/sim_flags.f --timing --timescale 1ns/1ps "${build_jobs[@]}" "${coverage_flags[@]}" \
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
  local folder=$1 name log verdict summary measures times extra=()
  name=$(basename "$folder")
  log=$log_dir/$name.log
  [ -n "${TB_WATCHDOG:-}" ] && extra+=("+watchdog=$TB_WATCHDOG")
  [ -n "$cov_data" ] && extra+=("+verilator+coverage+file+$cov_data/top-$name.dat")
  rm -f "$log_dir/$name.time"

  # Run the simulator under the case time limit
  # timeout stays in the foreground group, so a kill of the whole run still reaches the simulator.
  # bash's note of a simulator ended by a signal goes to the case log, not to the .time file.
  local TIMEFORMAT='%R %U %S'
  { time { timeout --foreground "$case_timeout" "$sim" +case="$folder" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" "${extra[@]}" > "$log" 2>&1; } 2>> "$log"; } 2> "$log_dir/$name.time"
  local status=$?
  read -r -a times < "$log_dir/$name.time"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [ -n "$summary" ] && [ "$(echo "$summary" | awk '{print $3}')" = 0 ] \
      && [ "$(echo "$summary" | awk '{print $1}')" != 0 ] && [ $status -eq 0 ]; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  [ -z "$summary" ] && summary="no summary, exit status $status"
  [ $status -eq 124 ] && summary="timed out after $case_timeout s, $summary"
  measures=$(grep -E '^MEASURE ' "$log" | sed 's/^MEASURE //' | paste -sd ';' -)

  # Count a known case that fails in another way than its listed issue
  # Every listed issue is a failed check of TB_KNOWN_CHECKS, so a known case that fails another
  # check, hits the watchdog, crashes or ends without its count is counted as failed.
  if [ "${KNOWN:-0}" = 1 ]; then
    other=$(grep -E '^\[[0-9]+\] FAIL ' "$log" | grep -vE "^\[[0-9]+\] FAIL (${known_checks// /|}):" | head -n 1)
    if [ -z "$other" ] && [ -n "$(echo "${summary}" | grep -E '^[0-9]+ passed')" ] && [ $status -eq 0 ]; then
      verdict="KNOWN ($verdict)"
    else
      summary="$summary, known issue failed otherwise: ${other:-exit status $status}"
    fi
  fi
  printf '%-32s %s  %s  %.0fs, cpu %.0fs%s\n' "$name" "$verdict" "$summary" "${times[0]:-0}" \
    "$(echo "${times[1]:-0} ${times[2]:-0}" | awk '{print $1 + $2}')" "${measures:+  [$measures]}"
  echo "$verdict" > "$log_dir/$name.verdict"

  # Record the counts, a run that checked nothing as one failure
  if [ -n "$results" ] && [ "${verdict#KNOWN}" = "$verdict" ]; then
    awk -v status=$status '/^[0-9]+ passed, [0-9]+ failed$/ {p = $1; f = $3; seen = 1}
      END {if (!seen || (status != 0 && f == 0) || (p == 0 && f == 0)) f++; print p + 0, f + 0}' "$log" \
      > "$results/$name.result"
  fi
}

[ -n "$results" ] && mkdir -p "$results" && rm -f "$results"/*.result

slot_limit=$jobs

# Order the cases, longest first
# A case's run time from an earlier run in the same log folder orders it, and a case never run
# before goes by the size of its folder, which grows with its frames and jobs. Starting the long
# cases first keeps one of them from ending the run alone.
ordered=()
while read -r _ folder; do
  ordered+=("$folder")
done < <(for folder in "${cases[@]}"; do
  name=$(basename "$folder")
  if [ -s "$log_dir/$name.time" ]; then
    cost=$(awk '{printf "%d", ($2 + $3) * 1000000}' "$log_dir/$name.time")
  else
    cost=$(du -sk "$folder" | cut -f1)
  fi
  echo "$cost $folder"
done | sort -k1,1nr -s)
cases=("${ordered[@]}")

# Run the cases, several at a time
echo "tb: running ${#cases[@]} cases, $jobs at a time${token_in:+ in the job slots of make}"
runnable=()
known_run=()
known_count=0
started=()
stopped=0
for folder in "${cases[@]}"; do
  name=$(basename "$folder")
  rm -f "$log_dir/$name.verdict"
  known=0
  if reason=$(known_reason "$name"); then
    known=1
    known_count=$((known_count + 1))
    if [ $run_known -eq 0 ]; then
      printf '%-32s KNOWN  %s\n' "$name" "$reason"
      continue
    fi
    known_run+=("$folder")
  else
    runnable+=("$folder")
  fi
  take_slot
  # Leave out the rest once a case of this run has failed, when asked to
  # Only the verdicts of cases started here are read, because another run may share the folder.
  if [ "$stop_on_fail" = 1 ] && [ ${#started[@]} -gt 0 ] && grep -qsx FAIL "${started[@]}"; then
    [ $stopped -eq 0 ] && echo "tb: a case failed, the remaining cases are not run"
    stopped=1
    release_slot "$slot"
    continue
  fi
  started+=("$log_dir/$name.verdict")
  KNOWN=$known run_case "$folder" &
  note_task
done
wait_slots

# Check that every case run left its coverage data
missing=0
if [ -n "$cov_data" ]; then
  for folder in "${cases[@]}"; do
    name=$(basename "$folder")
    [ -f "$log_dir/$name.verdict" ] || continue
    if [ ! -s "$cov_data/top-$name.dat" ]; then
      echo "tb: $name left no coverage data"
      missing=$((missing + 1))
    fi
  done
  echo "tb: $missing of the cases run left no coverage data"
  [ $missing -eq 0 ] && [ -n "$cov_done" ] && date > "$cov_done"
fi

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
for folder in "${known_run[@]}"; do
  name=$(basename "$folder")
  if [ "$(cat "$log_dir/$name.verdict" 2>/dev/null)" = FAIL ]; then
    failed=$((failed + 1))
    known_count=$((known_count - 1))
  fi
done
echo "tb: $known_count known issues not counted, logs in $log_dir"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
