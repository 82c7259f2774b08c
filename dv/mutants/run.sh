#!/usr/bin/env bash
# Mutant runner

set -u

TABLE=${TABLE:-dv/mutants/mutants.tsv}
ENABLED=${ENABLED:-dv/mutants/enabled.txt}
WAIVERS=${WAIVERS:-dv/mutants/waivers.txt}
OUT=${OUT:-build/mutants}
TIME_LIMIT=${TIME_LIMIT:-1800}
ROW_MEMORY=${ROW_MEMORY:-1000}
WATCHDOG_FACTOR=${WATCHDOG_FACTOR:-20}
TOP_DESIGN="-f rtl/dof_top.f -f rtl/dof_chk.f --output-groups 0 --output-split 1500"

source "$(dirname "$0")/../tb/job_slots.sh"

# Scale the rows run at once to the cores and the free memory
# Every row builds and runs on one core, so JOBS rows use JOBS cores. ROW_MEMORY (MB) covers the
# largest compile of the top-level model beside its simulation. Under a job server the tokens
# bound the rows instead, and a row starts only while ROW_MEMORY is still available.
if [ -z "${JOBS:-}" ] && [ -n "$token_in" ]; then
  JOBS=1000000
elif [ -z "${JOBS:-}" ]; then
  JOBS=$(slots_for_memory "$ROW_MEMORY")
fi
slots_text="$JOBS at a time"
[ -n "$token_in" ] && slots_text="in the job slots of make"
[ -n "$token_in" ] && [ "$JOBS" -lt 1000000 ] && slots_text+=", at most $JOBS at a time"

# Job slots
# Under a job server a task waits while less than ROW_MEMORY is available, unless none runs.
slot_limit=$JOBS
slot_ready() {
  [ -z "$token_in" ] || [ $running -eq 0 ] || [ "$(memory_available)" -ge "$ROW_MEMORY" ]
}

# Start a command in a slot of its own
start_task() {
  take_slot
  "$@" < /dev/null &
  note_task
}

mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)

# Share compiled objects between the copies
# Every model is built with one C++ file per class instead of grouped files, so a planted line
# recompiles only the files it changes and the rest are taken from the cache.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$OUT/ccache CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-4G} CCACHE_NOHASHDIR=1
  ccache --zero-stats > /dev/null
  echo "mutants: compiling through ccache in $CCACHE_DIR"
else
  echo "mutants: ccache not found, every model is compiled in full"
fi

# Pick the rows of enabled units
if [ ! -f "$TABLE" ]; then
  echo "mutants: no table $TABLE"
  echo "0 passed, 1 failed"
  exit 1
fi
enabled=$(grep -v '^#' "$ENABLED" 2>/dev/null | tr -s ' \n' ' ')
rows=$OUT/rows.tsv
awk -F '\t' -v enabled=" $enabled " '!/^#/ && $1 != "id" && NF >= 8 && index(enabled, " " $2 " ")' \
  "$TABLE" > "$rows"
echo "mutants: $(wc -l < "$rows") rows of enabled units ($enabled), $slots_text," \
  "$TIME_LIMIT s each at most"

# Find the table lines that are not a row of eight tab-separated fields with a number first
# Each is reported and counted as failed, because a row must never drop out unnoticed.
unread=$OUT/unread.tsv
awk -F '\t' '!/^#/ && NF > 0 && $1 != "id" && (NF != 8 || $1 !~ /^[0-9]+$/)' "$TABLE" > "$unread"
if [ -s "$unread" ]; then
  echo "mutants: $(wc -l < "$unread") table lines not understood:"
  sed 's/^/  /' "$unread"
fi

# Take the short top-level set and the unit test flags from make
# Every unit model, in the copies and unchanged, is built on one core with the flags of make
# test and one C++ file per class.
TOP_QUICK_NAMES=$(make -s --no-print-directory --eval 'mutants-quick: ; @echo $(TOP_QUICK)' mutants-quick)
UNIT_FLAGS="$(make -s --no-print-directory JOBS=1 --eval 'mutants-flags: ; @echo $(SIM_FLAGS)' \
  mutants-flags) --output-groups 0 --output-split 1500"
export TOP_QUICK_NAMES UNIT_FLAGS

# Name the top-level cases of a test column, or nothing for a unit test
cases_of() {
  case "$1" in
    top-quick) echo "$TOP_QUICK_NAMES" ;;
    top:*) echo "${1#top:}" | tr ',' ' ' ;;
  esac
}
export -f cases_of

# Write every top-level case that a row names, once for all rows
top_cases=$(cut -f 8 "$rows" | while read -r test; do cases_of "$test"; done | tr ' ' '\n' |
  sed '/^$/d' | sort -u | tr '\n' ' ')
units=$(cut -f 8 "$rows" | grep -v '^top' | sort -u | tr '\n' ' ')
rm -rf "$OUT/reference" "$OUT/cases"
mkdir -p "$OUT/reference/cases"

timed() {
  local file=$1
  shift
  /usr/bin/time -f '%e %U %S %M' -o "$file" "$@"
}

# Print the wall and CPU seconds of timed steps as "wall/cpu s"
times_of() {
  cat "$@" 2>/dev/null | awk 'NF >= 3 && $1 ~ /^[0-9.]+$/ {wall += $1; cpu += $2 + $3; seen = 1}
    END {if (seen) printf "%.0f/%.0f s", wall, cpu; else printf "-/- s"}'
}

# Run one unit test or one top-level case on the unchanged design
# The verdict goes to a .status file, because the tests run side by side.
reference_one() {
  local kind=$1 name=$2 status=0
  if [ "$kind" = unit ]; then
    timed "$OUT/reference/$name.build.time" timeout "$TIME_LIMIT" make --no-print-directory \
      BUILD="$OUT/reference" JOBS=1 SIM_FLAGS="$UNIT_FLAGS" "$OUT/reference/test/$name/sim" \
      > "$OUT/reference/$name.log" 2>&1 || status=1
    if [ $status -eq 0 ]; then
      timed "$OUT/reference/$name.run.time" timeout "$TIME_LIMIT" make --no-print-directory \
        BUILD="$OUT/reference" JOBS=1 SIM_FLAGS="$UNIT_FLAGS" "test-$name" >> "$OUT/reference/$name.log" 2>&1
      awk '{failed += $2} END {exit !(NR > 0 && failed == 0)}' "$OUT"/reference/test/"$name"/*.result \
        2>/dev/null || status=1
    fi
  else
    cp -rs "$OUT/cases/$name" "$OUT/reference/cases/"
    timed "$OUT/reference/$name.run.time" timeout "$TIME_LIMIT" env TB_BUILD="$OUT/reference/tb" TB_JOBS=1 \
      dv/tb/run_cases.sh --no-build "$OUT/reference/cases/$name" > "$OUT/reference/$name.log" 2>&1 || status=1
    grep -o '^\[[0-9]*\]' "$OUT/reference/tb/logs/$name.log" | tail -n 1 | tr -d '[]' \
      > "$OUT/reference/$name.cycles"
  fi
  [ $status -eq 0 ] && echo passed > "$OUT/reference/$name.status"
  printf 'mutants: unchanged %s %s %s in %s (build %s, run %s)\n' "$kind" "$name" \
    "$([ $status -eq 0 ] && echo passed || echo FAILED)" \
    "$(times_of "$OUT/reference/$name".*.time)" "$(times_of "$OUT/reference/$name.build.time")" \
    "$(times_of "$OUT/reference/$name.run.time")"
}

# Write the top-level cases and build the unchanged top-level model
# Under a job server the cases are written on this task's slot alone, and Verilator's make takes
# further slots from make.
reference_top() {
  local case_jobs=$JOBS
  [ -n "$token_in" ] && case_jobs=1
  echo "mutants: writing the top-level cases $top_cases"
  # shellcheck disable=SC2086
  if ! timed "$OUT/reference/cases.time" python3 dv/model/gen_cases.py "$OUT/cases" $top_cases \
      --jobs "$case_jobs" > "$OUT/cases.log" 2>&1; then
    tail -n 20 "$OUT/cases.log"
    echo "mutants: the top-level cases could not be written"
    return
  fi
  echo "mutants: wrote the top-level cases in $(times_of "$OUT/reference/cases.time")"
  timed "$OUT/reference/top-build.time" env TB_BUILD="$OUT/reference/tb" TB_JOBS="$case_jobs" \
    TB_DESIGN="$TOP_DESIGN" dv/tb/run_cases.sh --build-only > "$OUT/reference/top-build.log" 2>&1
  if [ -x "$OUT/reference/tb/obj/dof_tb_sim" ]; then
    echo "mutants: built the unchanged top-level model in $(times_of "$OUT/reference/top-build.time")"
    date > "$OUT/reference/top.status"
  else
    tail -n 20 "$OUT/reference/tb/build.log"
    echo "mutants: the unchanged top-level model does not build"
  fi
}

# Build and run the unchanged design first
# Its objects fill the cache before the copies compile, and a test that fails on the unchanged
# design would count every row against it as killed, so such a row is failed instead. The
# top-level model's cases and build start first because they take longest, the unit tests beside
# them, and the top-level cases once the model is built.
echo "mutants: running the unit tests and top-level cases on the unchanged design"
reference_started=$SECONDS
if [ -n "$top_cases" ]; then
  start_task reference_top
  top_task=$!
fi
for unit in $units; do
  start_task reference_one unit "$unit"
done
reference_ok=1
if [ -n "$top_cases" ]; then
  wait_task "$top_task"
  if [ -f "$OUT/reference/top.status" ]; then
    for name in $top_cases; do
      start_task reference_one case "$name"
    done
  else
    reference_ok=0
  fi
fi
wait_slots
reference_failed=" "
for name in $units $top_cases; do
  [ -f "$OUT/reference/$name.status" ] || reference_failed+="$name "
done
echo "mutants: the unchanged design took $((SECONDS - reference_started)) s," \
  "$(times_of "$OUT"/reference/*.time | sed 's:^[^/]*/::') of processor time"

# Run one mutant in its own copy and print "id<TAB>unit<TAB>test<TAB>status<TAB>times"
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$6 new=$7 test=$8
  local dir=$OUT/$id
  rm -rf "$dir"
  mkdir -p "$dir"

  # Copy the tree without its build folders
  # Modification times are kept, so make in the copy rebuilds only what the row changes.
  timed "$dir/copy.time" bash -c 'find . -mindepth 1 -maxdepth 1 ! -name "build*" ! -name .git \
    -exec cp -rp {} "$1"/ \;' _ "$dir"

  # Check the line, then plant the fault
  local current
  current=$(sed -n "${line}p" "$dir/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "line gone" "-"
    return
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$dir/$file" <<'EOF'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["LINE"]) - 1
text = lines[number]
lines[number] = text[:len(text) - len(text.lstrip())] + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
EOF

  # Build the test's model in the copy, then run it in the time left
  local names build_status=0 status=0 started=$SECONDS results logs known=""

  # Give the run the time left after the build, at least one second
  # timeout takes 0 as no limit at all, and a build that ends at the limit must not lift it.
  time_left() {
    local left=$((TIME_LIMIT - (SECONDS - started)))
    echo $((left > 0 ? left : 1))
  }

  names=$(cases_of "$test")
  echo "mutants: $id building for $test" >&2
  if [ -n "$names" ]; then
    timed "$dir/build.time" timeout "$TIME_LIMIT" env TB_BUILD="$dir/build/tb" TB_JOBS=1 \
      TB_DESIGN="$TOP_DESIGN" "$dir/dv/tb/run_cases.sh" --build-only > "$dir/build.log" 2>&1
    build_status=$?
    if [ $build_status -eq 0 ]; then
      mkdir -p "$dir/cases"
      for name in $names; do
        cp -rs "$OUT/cases/$name" "$dir/cases/"
        [[ "$reference_failed" == *" $name "* ]] && known+="$name "
      done
      # Arm the watchdog at WATCHDOG_FACTOR times the longest unchanged run of these cases
      # The testbench's own default is sized for full-HD jobs, far longer than these cases, and a
      # row that hangs must be caught well inside the time limit. The factor leaves the waits of
      # a case room to fail on their own first.
      local watchdog=0 cycles
      for name in $names; do
        cycles=$(cat "$OUT/reference/$name.cycles" 2>/dev/null)
        [ -n "$cycles" ] && [ "$cycles" -gt "$watchdog" ] && watchdog=$cycles
      done
      watchdog=$((watchdog * WATCHDOG_FACTOR))
      [ "$watchdog" -eq 0 ] && watchdog=""
      echo "mutants: $id running $(echo $names | wc -w) top-level cases," \
        "watchdog ${watchdog:-testbench default} cycles" >&2
      # A top-level run stops at its first failed case.
      # shellcheck disable=SC2046
      timed "$dir/run.time" timeout "$(time_left)" env \
        TB_BUILD="$dir/build/tb" TB_JOBS=1 TB_RESULTS="$dir/build/test/top" TB_STOP_ON_FAIL=1 \
        TB_WATCHDOG="$watchdog" "$dir/dv/tb/run_cases.sh" --no-build $(printf "$dir/cases/%s " $names) \
        > "$dir/run.log" 2>&1
      status=$?
    fi
    results=("$dir"/build/test/top/*.result)
    logs=("$dir"/build/tb/logs/*.log)
  else
    [[ "$reference_failed" == *" $test "* ]] && known="$test"
    timed "$dir/build.time" timeout "$TIME_LIMIT" make --no-print-directory -C "$dir" BUILD=build \
      JOBS=1 SIM_FLAGS="$UNIT_FLAGS" "build/test/$test/sim" > "$dir/build.log" 2>&1
    build_status=$?
    if [ $build_status -eq 0 ]; then
      echo "mutants: $id running test-$test" >&2
      timed "$dir/run.time" timeout "$(time_left)" make --no-print-directory \
        -C "$dir" BUILD=build JOBS=1 SIM_FLAGS="$UNIT_FLAGS" TEST_STOP_ON_FAIL=1 "test-$test" \
        > "$dir/run.log" 2>&1
      status=$?
    fi
    results=("$dir"/build/test/"$test"/*.result)
    logs=("$dir"/build/test/"$test"/*.log)
  fi

  # Find a simulator ended by a signal from outside
  # The kernel's out-of-memory killer or a stray kill ends it with 128 plus HUP, INT, KILL or TERM,
  # which run_cases.sh prints as the case's exit status and bash notes in the case log. The pipe of
  # a unit test hides that status, so a seed log that stops without its count or an error counts too.
  local signal="" result
  if [ $build_status -eq 0 ]; then
    if [[ " 129 130 137 143 " == *" $status "* ]]; then
      signal="exit status $status"
    elif [ -n "$names" ]; then
      signal=$(grep -hoE 'exit status (129|130|137|143)\b|line [0-9]+: +[0-9]+ (Killed|Terminated|Hangup)' \
        "$dir/run.log" "${logs[@]}" 2>/dev/null | head -n 1)
    else
      for result in "${results[@]}"; do
        [ -f "$result" ] || continue
        grep -qsE '^[0-9]+ passed, [0-9]+ failed$|%Error|%Fatal' "${result%.result}.log" && continue
        signal="$(basename "${result%.result}.log") stops without its count or an error"
        break
      done
    fi
  fi

  # Classify the outcome
  # A build error, a time-out or a simulator killed from outside is no kill, and neither is a
  # failure of a test that also fails on the unchanged design. An error or assertion in the log of
  # a run whose counts all pass is a fault of the test, so that row fails instead of counting as
  # killed.
  local verdict first
  if [ $build_status -eq 124 ] || [ $status -eq 124 ]; then
    verdict="did not finish (time limit)"
  elif grep -qsE ' FAIL  timed out after [0-9]+ s' "$dir/run.log"; then
    verdict="did not finish (case time limit)"
  elif [ -n "$signal" ]; then
    verdict="undecided (killed from outside, $signal)"
  elif [ $build_status -ne 0 ]; then
    if grep -qsE '^%Error' "$dir/build.log" "$dir"/build/tb/build.log "$dir"/build/test/*/build.log; then
      verdict="does not build"
    else
      verdict="did not build"
    fi
  elif [ -n "$known" ]; then
    verdict="not counted (fails unchanged: $known)"
  elif [ ! -f "${results[0]}" ]; then
    verdict="did not run"
  elif first=$(grep -l -v '^[0-9]* 0$' "${results[@]}" | head -n 1) && [ -n "$first" ]; then
    first=$(basename "$first" .result)
    if grep -qs 'watchdog expired' "${logs[@]}"; then
      verdict="killed (watchdog)"
    else
      verdict="killed"
    fi
    [ -n "$names" ] && verdict+=" by $first"
  elif grep -qsE '%Error|Assertion failed' "${logs[@]}"; then
    verdict="check fired in a passing run"
  else
    verdict="survived"
  fi

  # Sum the wall and CPU seconds of each step
  local times="" step
  for step in copy build run; do
    if [ -f "$dir/$step.time" ]; then
      times+=$(tail -n 1 "$dir/$step.time" | awk '{printf "%.0f/%.0f ", $1, $2 + $3}')
    else
      times+="-/- "
    fi
  done
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$verdict" "$times"
}
# Run the mutants, the top-level rows first because they take longest
results=$OUT/results.tsv
started=$SECONDS
mkdir -p "$OUT/results"
rm -f "$OUT"/results/*.tsv
while IFS=$'\t' read -r -a fields; do
  start_task eval 'run_one "${fields[@]:0:8}" > "$OUT/results/${fields[0]}.tsv"'
done < <(awk -F '\t' '{print ($8 == "top-quick" ? 0 : $8 ~ /^top:/ ? 1 : 2) "\t" $0}' "$rows" |
  sort -s -t "$(printf '\t')" -k1,1n | cut -f 2-)
wait_slots

# Give a row whose run left no result a line of its own, so it counts as failed
while IFS=$'\t' read -r id unit _ _ _ _ _ test _; do
  [ -s "$OUT/results/$id.tsv" ] || printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "no result" "-/- -/- -/-" \
    > "$OUT/results/$id.tsv"
done < "$rows"
cat "$OUT"/results/*.tsv 2>/dev/null | sort -n > "$results"
echo "mutants: rows took $((SECONDS - started)) s"

# Report
# A survivor listed in the waiver file is reported with its kind and left out of the count; more
# than two rows argued equivalent is itself a failure. Times are wall/CPU seconds.
printf '%-4s %-6s %-24s %-22s %s\n' id unit test "copy build run" result
awk -F '\t' 'FNR == NR {if ($0 !~ /^#/ && NF >= 3) kind[$1] = $2; next}
  {note = ($4 == "survived" && ($1 in kind)) ? " (" kind[$1] ")" : ""
   printf "%-4s %-6s %-24s %-22s %s%s\n", $1, $2, $3, $5, $4, note}' "$WAIVERS" "$results"
if [ -n "${OBJCACHE:-}" ]; then
  ccache --show-stats 2>/dev/null | grep -E '^ *(Hits|Misses):' | head -n 2 | sed 's/^ */mutants: ccache /'
fi
awk -F '\t' -v top="$reference_ok" -v unread="$(wc -l < "$unread")" \
  'FNR == NR {if ($0 !~ /^#/ && NF >= 3) {kind[$1] = $2; if ($2 == "waived") waived++}; next}
  $4 ~ /^killed/ {passed++; next}
  $4 == "survived" && ($1 in kind) {next}
  {failed++}
  END {if (waived > 2) {print "mutants: more than two rows waived"; failed++}
       if (!top) {print "mutants: the unchanged top-level model did not build or its cases were not written"; failed++}
       if (unread > 0) {print "mutants: " unread " table lines not understood"; failed += unread}
       printf "%d passed, %d failed\n", passed, failed; exit (failed > 0 || passed == 0)}' "$WAIVERS" "$results"
