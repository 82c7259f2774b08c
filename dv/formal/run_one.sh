#!/usr/bin/env bash
# Run one proof file

set -u
file=$1
out=$2
name=$(basename "$file")
name=${name%.*}

# Pick the tool by the file's kind
case $file in
  *.eqy) command=(eqy -f -j 2 -d "$out/$name" "$file") ;;
  *) command=(sby -f -j 2 --prefix "$out/$name" "$file") ;;
esac

# Run it and leave the verdict for the summary
echo "formal $name: running"
if "${command[@]}" > "$out/$name.log" 2>&1; then
  echo "formal $name: passed"
  echo passed > "$out/$name.verdict"
else
  grep -E 'DONE|failed assertion|unreached|Failed to prove|ERROR' "$out/$name.log"
  echo "formal $name: failed"
  echo failed > "$out/$name.verdict"
fi
