#!/usr/bin/env bash
# Summarize the jobs of one target from their .rc files, each beside its .log.
# A job passes on exit code 0. A missing result fails, and a failure shows the end of its log.
set -u
target=$1
shift
passed=0
failed=0
for rc_file in "$@"; do
  name=$(basename "$rc_file" .rc)
  log=${rc_file%.rc}.log
  rc=$(cat "$rc_file" 2>/dev/null || echo missing)
  if [ "$rc" = "0" ]; then
    passed=$((passed + 1))
    printf 'PASS  %s\n' "$name"
  else
    failed=$((failed + 1))
    printf 'FAIL  %s (rc=%s, log %s)\n' "$name" "$rc" "$log"
    [ -f "$log" ] && tail -n 20 "$log" | sed 's/^/      /'
  fi
done
echo "$target: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
