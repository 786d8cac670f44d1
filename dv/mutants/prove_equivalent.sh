#!/usr/bin/env bash
# Prove with eqy that each mutant listed in equivalent.txt leaves its module's ports unchanged.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/mutants/eqy
mkdir -p "$out"
status=0

# The SRAM macros are the same on both sides, so they are read as empty boxes with their ports
python3 - "$root/rtl/macros" "$out/macro_boxes.sv" <<'PY'
import pathlib, re, sys
boxes = []
for path in sorted(pathlib.Path(sys.argv[1]).glob("*.sv")):
    header = re.search(r"module\s+\w+.*?\);", path.read_text(), re.S).group(0)
    boxes.append("(* blackbox *)\n" + header + "\nendmodule\n")
pathlib.Path(sys.argv[2]).write_text("\n".join(boxes))
PY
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
  # A file named box:PATH is an unmutated submodule, read as an empty box with its ports on both sides
  sources="$out/macro_boxes.sv"
  for f in $files; do
    case $f in
      box:*)
        python3 - "$root/${f#box:}" "$dir/$(basename "${f#box:}" .sv)_box.sv" <<'PY'
import pathlib, re, sys
header = re.search(r"module\s+\w+.*?\);", pathlib.Path(sys.argv[1]).read_text(), re.S).group(0)
pathlib.Path(sys.argv[2]).write_text("(* blackbox *)\n" + header + "\nendmodule\n")
PY
        sources="$sources $dir/$(basename "${f#box:}" .sv)_box.sv" ;;
      *) sources="$sources $root/$f" ;;
    esac
  done
  parameters=""
  [ "$params" = "-" ] || parameters="-G $params"
  for side in gold gate; do
    printf '[%s]\nread_slang %s %s/%s.sv --top %s %s\nprep -top %s\n\n' \
      "$side" "$sources" "$dir" "$side" "$top" "$parameters" "$top"
  done > "$dir/$id.eqy"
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
