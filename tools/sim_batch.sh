#!/usr/bin/env bash
# Run the rows of a lanes file in one poppy batch, which compiles each distinct build once, and give
# every row the log, exit code and duration of its test.
# usage: sim_batch.sh TIMEOUT LANES OUT TEST_DIR FILES TOP NAME...
set -u
timeout=$1
lanes=$2
out=$3
test_dir=$4
files=$5
top=$6
shift 6

rm -rf "$out"
poppy batch --plain -j 1 ${SIM_OPTIONS:---threads 1 --repeat} --timeout "$timeout" --lanes "$lanes" --out "$out" \
  -f "$files" --top "$top" > "$out.log" 2>&1

# ROWS
# records.txt has one line a row: "ROW V EXIT status=N", or "ROW V NONE timeout" for a row that ran
# out of time. Anything else, or no record at all, fails the test.
row=0
for name in "$@"; do
  log=$test_dir/$name.log
  if [ -d "$out/rows/$row" ]; then
    cat "$out/rows/$row/stdout" "$out/rows/$row/stderr" > "$log" 2>/dev/null

    # A row writes its files below its own folder, by their paths from the working folder
    [ -d "$out/rows/$row/files" ] && cp -a "$out/rows/$row/files/." .

    # A file written by its absolute path lands below root. It is copied back file by file, because a copy of
    # the whole tree would give folders such as /tmp the modes of the row's own.
    if [ -d "$out/rows/$row/root" ]; then
      (cd "$out/rows/$row/root" && find . -type f) | while read -r file; do
        mkdir -p "/$(dirname "${file#./}")" && cp -p "$out/rows/$row/root/$file" "/${file#./}"
      done
    fi
    born=$(stat -c %W "$out/rows/$row")
    ended=$(stat -c %Y "$out/rows/$row/stdout" 2>/dev/null || echo "$born")
    echo $((ended - born)) > "$test_dir/$name.time"
  else
    cp "$out.log" "$log"
  fi
  record=$(sed -n "s/^$row V //p" "$out/records.txt" 2>/dev/null)
  case $record in
    "EXIT status="*) rc=${record#EXIT status=} ;;
    "NONE timeout"*) rc=124 ;;
    *)
      rc=125
      echo "batch record of row $row: ${record:-none}" >> "$log"
      ;;
  esac
  echo "$rc" > "$test_dir/$name.rc"
  row=$((row + 1))
done
