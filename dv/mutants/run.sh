#!/usr/bin/env bash
# Mutant runner

set -u

TABLE=${TABLE:-dv/mutants/mutants.tsv}
ENABLED=${ENABLED:-dv/mutants/enabled.txt}
OUT=${OUT:-build/mutants}
JOBS=${JOBS:-$(nproc)}
TIME_LIMIT=${TIME_LIMIT:-1800}

# Run one mutant in its own copy and print "id<TAB>unit<TAB>test<TAB>status"
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$6 new=$7 test=$8
  local dir=$OUT/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  # Build folders (build and every build_* beside it) stay behind, so OUT is never copied.
  find . -mindepth 1 -maxdepth 1 ! -name 'build*' ! -name .git -exec cp -r {} "$dir"/ \;

  # Check the line, then plant the fault
  local current
  current=$(sed -n "${line}p" "$dir/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "line gone"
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

  # Run the test that should catch it
  # A unit test not yet listed in the Makefile is included on its own.
  local args=(BUILD=build JOBS=1)
  if [ -f "$dir/dv/unit/$test/test.mk" ] && ! grep -q "dv/unit/$test\b" "$dir/Makefile"; then
    args+=(TESTS="dv/unit/$test")
  fi
  # A top-level run stops at its first failed case, so a mutant that hangs every case costs one
  # watchdog period, not one per case.
  echo "mutants: $id running test-$test" >&2
  TB_STOP_ON_FAIL=1 timeout "$TIME_LIMIT" make --no-print-directory -C "$dir" "${args[@]}" "test-$test" > "$dir/run.log" 2>&1
  local status=$?

  # Classify the outcome
  # A run without results whose compiler reported an error did not build.
  local results=("$dir"/build/test/"$test"/*.result)
  local verdict
  if [ $status -eq 124 ]; then
    verdict="did not finish (time limit)"
  elif [ ! -f "${results[0]}" ]; then
    if grep -rqsE '^%Error' "$dir/run.log" $(find "$dir/build" -name build.log 2>/dev/null); then
      verdict="does not build"
    else
      verdict="did not run"
    fi
  elif awk '{failed += $2} END {exit !(failed > 0)}' "${results[@]}"; then
    verdict="killed"
  elif grep -qsE '%Error|Assertion failed' "$dir"/build/test/"$test"/*.log; then
    verdict="killed (check fired)"
  else
    verdict="survived"
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$verdict"
}
export -f run_one
export OUT TIME_LIMIT

# Pick the rows of enabled units
if [ ! -f "$TABLE" ]; then
  echo "mutants: no table $TABLE"
  echo "0 passed, 1 failed"
  exit 1
fi
enabled=$(grep -v '^#' "$ENABLED" 2>/dev/null | tr -s ' \n' ' ')
mkdir -p "$OUT"
rows=$OUT/rows.tsv
awk -F '\t' -v enabled=" $enabled " '!/^#/ && $1 != "id" && NF >= 8 && index(enabled, " " $2 " ")' \
  "$TABLE" > "$rows"
echo "mutants: $(wc -l < "$rows") rows of enabled units ($enabled) with $JOBS jobs"

# Run the mutants in parallel
results=$OUT/results.tsv
tr '\n' '\0' < "$rows" | xargs -0 -P "$JOBS" -I {} bash -c \
  'IFS=$'"'"'\t'"'"' read -r -a f <<< "$1"; run_one "${f[@]:0:8}"' _ {} | sort -n > "$results"

# Report
# A survivor listed in the waiver file is reported with its kind and left out of the count; more
# than two rows argued equivalent is itself a failure.
WAIVERS=${WAIVERS:-dv/mutants/waivers.txt}
printf '%-4s %-6s %-8s %s\n' id unit test result
awk -F '\t' 'FNR == NR {if ($0 !~ /^#/ && NF >= 3) kind[$1] = $2; next}
  {note = ($4 == "survived" && ($1 in kind)) ? " (" kind[$1] ")" : ""
   printf "%-4s %-6s %-8s %s%s\n", $1, $2, $3, $4, note}' "$WAIVERS" "$results"
awk -F '\t' 'FNR == NR {if ($0 !~ /^#/ && NF >= 3) {kind[$1] = $2; if ($2 == "waived") waived++}; next}
  $4 ~ /^killed/ {passed++; next}
  $4 == "survived" && ($1 in kind) {next}
  {failed++}
  END {if (waived > 2) {print "mutants: more than two rows waived"; failed++}
       printf "%d passed, %d failed\n", passed, failed; exit (failed > 0 || passed == 0)}' "$WAIVERS" "$results"
