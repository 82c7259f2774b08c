#!/usr/bin/env bash
# Run one proof task

set -u
out=$1
file=$2
task=${3:-}
limit=${FORMAL_TIMEOUT:-2400}
name=$(basename "$file")
name=${name%.*}
label=$name${task:+:$task}
stem=$out/$name${task:+_$task}

# Pick the tool by the file's kind
# Each task gets its own work folder with -d, which also gives it a status database of its own.
# Under --prefix the tasks of one file share a database, and two tasks that start together can
# fail on it with an SQLite disk I/O error.
case $file in
  *.eqy) command=(eqy -f -j "${FORMAL_EQY_JOBS:-1}" -d "$stem" "$file") ;;
  *) command=(sby -f -d "$stem" "$file" "$task") ;;
esac

# Keep the tools off make's job server
# The task already holds its slot, and sby and eqy would otherwise take further tokens of the
# server that the other CI stages share.
command=(env -u MAKEFLAGS -u MFLAGS "${command[@]}")

# Run it under the time limit
# The limit stops the tool with TERM, which also ends its solvers.
echo "formal $label: running"
rm -f "$stem.verdict"
started=$SECONDS
timeout --kill-after=30 "$limit" "${command[@]}" > "$stem.log" 2>&1
status=$?
elapsed=$((SECONDS - started))

# Count the properties of a proof task's model
# SymbiYosys passes a task with nothing to check, so a task whose model holds no assertion, or in
# cover mode no cover statement, fails.
properties=1
if [ $status -eq 0 ] && [[ $file == *.sby ]]; then
  mode=$(sby --dumpcfg "$file" "$task" | awk '/^\[/ {options = ($0 == "[options]")} options && $1 == "mode" {print $2}')
  flavor=assert
  [ "$mode" = cover ] && flavor=cover
  properties=$(grep -csF -e "parameter \\FLAVOR \"$flavor\"" -e "cell \$$flavor " "$stem/model/design.il")
  properties=${properties:-0}
  echo "formal $label: ${mode:-unknown} mode, $properties $flavor properties"
fi

# Pass only a run that exits cleanly, reports its own pass and checks at least one property
# An undecided or timed-out task counts as failed.
if [ $status -eq 0 ] && [ "${properties:-0}" -gt 0 ] && grep -q 'DONE (PASS, rc=0)' "$stem.log"; then
  echo "formal $label: passed in $elapsed s"
  echo passed > "$stem.verdict"
  exit 0
fi
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  echo "formal $label: timed out after $limit s"
elif [ "${properties:-0}" -eq 0 ]; then
  echo "formal $label: the model holds no $flavor property"
else
  grep -E 'DONE|failed assertion|unreached|Failed to prove|ERROR' "$stem.log"
  grep -hs -A1 'error:' "$stem"/model/*.log | head -n 10
fi
echo "formal $label: failed in $elapsed s"
echo failed > "$stem.verdict"
exit 0
