#!/usr/bin/env bash
# Print the summary of every CI target in order, then one line per target with its result and end time.
set -u
dir=$1
shift
start=$(cat "$dir/start")
status=0
last=
last_end=0
for target in "$@"; do
  echo "== $target"
  if [ -f "$dir/$target.summary" ]; then
    cat "$dir/$target.summary"
  else
    echo "no summary: its jobs did not all finish"
  fi
done
echo "== make ci"
for target in "$@"; do
  rc=$(cat "$dir/$target.status" 2>/dev/null || echo missing)
  end=$(cat "$dir/$target.end" 2>/dev/null || echo 0)
  if [ "$rc" = "0" ]; then
    result=PASS
  else
    result="FAIL (rc=$rc)"
    status=1
  fi
  if [ "$end" -gt 0 ]; then
    printf '%-9s %-16s jobs done %5d s after the start\n' "$target" "$result" $((end - start))
  else
    printf '%-9s %s\n' "$target" "$result"
  fi
  if [ "$end" -gt "$last_end" ]; then
    last_end=$end
    last=$target
  fi
done
echo "make ci took $(($(date +%s) - start)) s, the last target to end was ${last:-none}"
exit $status
