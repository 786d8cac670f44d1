#!/usr/bin/env bash
# Apply each mutant of the table to its own copy of the tree and run its test there.
# These are deliberate test bugs, never applied to the product tree.
# A mutant is killed when its test fails. A copy that does not build, a time-out and a crash are reported as
# such, never as killed.
# With no argument every selected mutant runs and the summary follows. "list" prints the selected ids,
# "one ID" runs one mutant into ID.result, and "report" gives the summary of those results.
# "try ID TEST" runs a row's fault against another test, to check a cheaper test before the row names it.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
out=${MUTANT_DIR:-$root/build/mutants}
jobs=${JOBS:-$(nproc)}
mode=${1:-all}
mkdir -p "$out"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$out/$id
  rm -rf "$copy" && mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    printf '%s\tline-gone\t%s\n' "$id" "$test"
    return
  fi
  NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  (cd "$copy" && make --no-print-directory test-"$test" BUILD=build > "$copy/run.log" 2>&1)
  local log=$copy/build/test/$test.log rc
  rc=$(cat "$copy/build/test/$test.rc" 2>/dev/null || echo missing)
  # A compiler-style "FILE:LINE: error:" line before any verdict is a build error, whatever its wording
  local build_error="error.*(syntax|parse|elaborat|undeclared|unknown)|^[^ :]+:[0-9]+(:[0-9]+)?: error:"
  if [ "$rc" = "missing" ] ||
    { ! grep -q "^TEST" "$log" 2>/dev/null && grep -qiE "$build_error" "$log" 2>/dev/null; }; then
    printf '%s\tno-build\t%s\n' "$id" "$test"
  elif [ "$rc" = "0" ] && grep -q "^TEST PASSED" "$log"; then
    printf '%s\tsurvived\t%s\n' "$id" "$test"
  elif [ "$rc" = "124" ]; then
    printf '%s\ttimeout\t%s\n' "$id" "$test"
  elif [ "$rc" = "125" ] || [ "$rc" -ge 128 ] 2>/dev/null; then
    # A run ended by a signal is a crash of the simulator or the machine, not a failed test. Code 125 is a
    # batch row with no exit status.
    printf '%s\tcrashed\t%s\n' "$id" "$test"
  else
    printf '%s\tkilled\t%s\n' "$id" "$test"
  fi
}
export -f run_one
export out root

# SELECTION
# Rows whose test is not in the CI list run only with ALL set
selected_rows() {
  tail -n +2 "$table" | while IFS=$'\t' read -r id file line class operator old new test; do
    [ -z "${ONLY:-}" ] || [[ " $ONLY " == *" $id "* ]] || continue
    grep -q "^$test\b" "$root/dv/mutants/ci_tests.txt" 2>/dev/null || [ -n "${ALL:-}" ] || continue
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test"
  done
}

case $mode in
  list)
    selected_rows | cut -f1
    exit 0
    ;;
  one)
    row=$(selected_rows | grep "^$2"$'\t') || { echo "mutant $2 is not selected"; exit 1; }
    IFS=$'\t' read -r id file line old new test <<< "$row"
    start=$(date +%s)
    run_one "$id" "$file" "$line" "$old" "$new" "$test" > "$out/$id.result"
    echo $(($(date +%s) - start)) > "$out/$id.time"
    exit 0
    ;;
  try)
    row=$(ALL=1 selected_rows | grep "^$2"$'\t') || { echo "no mutant $2 in the table"; exit 1; }
    IFS=$'\t' read -r id file line old new test <<< "$row"
    out=$out/try/$3
    mkdir -p "$out"
    run_one "$id" "$file" "$line" "$old" "$new" "$3"
    exit 0
    ;;
  report)
    selected_rows | while IFS=$'\t' read -r id file line old new test; do
      cat "$out/$id.result" 2>/dev/null || printf '%s\tmissing\t%s\n' "$id" "$test"
    done | sort > "$out/results.tsv"
    ;;
  all)
    selected_rows | tr '\t\n' '\0\0' | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort > "$out/results.tsv"
    ;;
  *)
    echo "usage: $0 [list | one ID | try ID TEST | report]"
    exit 1
    ;;
esac

cat "$out/results.tsv"
ALL=1 selected_rows | while IFS=$'\t' read -r id file line old new test; do
  grep -q "^$id"$'\t' "$out/results.tsv" || echo "$id not run, because $test is not in dv/mutants/ci_tests.txt"
done
total=$(wc -l < "$out/results.tsv")
killed=$(grep -c $'\tkilled\t' "$out/results.tsv")
echo "mutants: $killed killed of $total run"
[ "$total" -gt 0 ] || { echo "no mutant was run"; exit 1; }
status=0
while IFS=$'\t' read -r id result test; do
  [ "$result" = killed ] && continue
  if [ "$result" = missing ]; then
    echo "$id has no result"
    status=1
    continue
  fi
  if grep -q "^$id\b" "$root/dv/mutants/equivalent.txt" 2>/dev/null; then
    echo "$id $result, proved equivalent by dv/mutants/prove_equivalent.sh"
  elif grep -q "^$id\b" "$root/dv/mutants/known_survivors.txt" 2>/dev/null; then
    echo "$id $result, known issue: $(grep "^$id\b" "$root/dv/mutants/known_survivors.txt" | cut -f2-)"
  elif grep -q "^$id\b" "$root/dv/mutants/waived.txt" 2>/dev/null; then
    echo "$id $result, waived: $(grep "^$id\b" "$root/dv/mutants/waived.txt" | cut -f2-)"
  else
    echo "$id $result against $test"
    status=1
  fi
done < "$out/results.tsv"
exit $status
