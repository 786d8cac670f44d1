#!/usr/bin/env bash
# Summarize a regression folder: every <test>.rc beside its <test>.log.
# A test passes when its simulator exit code is 0 and its log holds the PASSED line.
# Tests named in the known-failures list may fail without failing the regression.
set -u
dir=$1
known=${2:-/dev/null}
passed=0
failed=0
known_failed=0
for rc_file in "$dir"/*.rc; do
  [ -e "$rc_file" ] || { echo "no test results in $dir"; exit 1; }
  name=$(basename "$rc_file" .rc)
  log="$dir/$name.log"
  rc=$(cat "$rc_file")
  if [ "$rc" = "0" ] && grep -q "^TEST PASSED" "$log" && ! grep -q "^TEST FAILED" "$log"; then
    passed=$((passed + 1))
    printf 'PASS  %s\n' "$name"
  elif grep -q "^$name\b" "$known"; then
    known_failed=$((known_failed + 1))
    printf 'KNOWN %s (rc=%s, listed in the known issues)\n' "$name" "$rc"
  else
    failed=$((failed + 1))
    printf 'FAIL  %s (rc=%s, log %s)\n' "$name" "$rc" "$log"
  fi
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
