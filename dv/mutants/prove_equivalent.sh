#!/usr/bin/env bash
# Prove with eqy that each mutant listed in equivalent.txt leaves its module's ports unchanged.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${MUTANT_DIR:-$root/build/mutants}/eqy
mkdir -p "$out"
status=0

# Write an empty box with the ports of each module named, read the same on both sides
write_boxes() {
  local target=$1
  shift
  python3 - "$target" "$@" <<'PY'
import pathlib, re, sys
boxes = []
for path in sys.argv[2:]:
    header = re.search(r"module\s+\w+.*?\);", pathlib.Path(path).read_text(), re.S).group(0)
    boxes.append("(* blackbox *)\n" + header + "\nendmodule\n")
pathlib.Path(sys.argv[1]).write_text("\n".join(boxes))
PY
}

# The SRAM macros are the same on both sides, so they are read as empty boxes with their ports
write_boxes "$out/macro_boxes.sv" "$root"/rtl/macros/*.sv

# The group patterns of equivalent.txt carry wildcards for eqy, not for the shell
set -f
while IFS=$'\t' read -r id top params files reason; do
  [ -z "${ONLY:-}" ] || [[ " $ONLY " == *" $id "* ]] || continue
  row=$(grep "^$id"$'\t' "$root/dv/mutants/table.tsv")
  file=$(echo "$row" | cut -f2)
  line=$(echo "$row" | cut -f3)
  new=$(echo "$row" | cut -f7)
  dir=$out/$id
  rm -rf "$dir" && mkdir -p "$dir"
  cp "$root/$file" "$dir/gold.sv"
  NEW="$new" LINE="$line" python3 - "$dir/gold.sv" "$dir/gate.sv" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
index = int(os.environ["LINE"]) - 1
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["NEW"]
open(sys.argv[2], "w").write("\n".join(lines))
PY
  # A file named box:PATH is an unmutated submodule, read as an empty box with its ports on both sides. A word
  # group:PATTERN joins the matched signals of that name into one partition, to spare the start-up of a proof
  # for every bit of a wide bus. A word nomatch:NAME keeps a mutated register out of the cut points, so the
  # proof compares what it drives rather than the register itself.
  sources="$out/macro_boxes.sv"
  groups=""
  nomatch=""
  for f in $files; do
    case $f in
      box:*)
        box="$dir/$(basename "${f#box:}" .sv)_box.sv"
        write_boxes "$box" "$root/${f#box:}"
        sources="$sources $box" ;;
      group:*) groups="$groups${f#group:} " ;;
      nomatch:*) nomatch="$nomatch${f#nomatch:} " ;;
      *) sources="$sources $root/$f" ;;
    esac
  done
  parameters=""
  [ "$params" = "-" ] || parameters="-G $params"
  for side in gold gate; do
    printf '[%s]\nread_slang %s %s/%s.sv --top %s %s\nprep -top %s\n\n' \
      "$side" "$sources" "$dir" "$side" "$top" "$parameters" "$top"
  done > "$dir/$id.eqy"
  if [ -n "$nomatch" ]; then
    printf '[match *]\n' >> "$dir/$id.eqy"
    for name in $nomatch; do printf 'gold-nomatch %s\ngate-nomatch %s\n' "$name" "$name" >> "$dir/$id.eqy"; done
    printf '\n' >> "$dir/$id.eqy"
  fi
  if [ -n "$groups" ]; then
    printf '[collect *]\n' >> "$dir/$id.eqy"
    for pattern in $groups; do printf 'group %s\n' "$pattern" >> "$dir/$id.eqy"; done
    printf '\n' >> "$dir/$id.eqy"
  fi
  # PDR proves each partition for every reachable state, and its structural hashing makes the many unchanged
  # adder partitions cheap, where SAT induction took seconds on each of them
  printf '[strategy pdr]\nuse sby\nengine abc pdr\ndepth 5\n' >> "$dir/$id.eqy"
  if (cd "$dir" && timeout "${EQY_TIMEOUT:-3600}" eqy -j "${EQY_JOBS:-2}" -f "$id.eqy" > eqy.log 2>&1) && grep -q "DONE (PASS" "$dir/eqy.log"; then
    echo "$id equivalent (eqy)"
  else
    echo "$id not proved, see $dir/eqy.log"
    status=1
  fi
done < <(grep -v '^#' "$root/dv/mutants/equivalent.txt")
exit $status
