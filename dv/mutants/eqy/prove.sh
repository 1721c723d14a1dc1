#!/usr/bin/env bash
# Prove one mutant row equivalent: ./prove.sh M14, or ./prove.sh M03 prove2
# to run some tasks of an .sby file only
# A row with an .eqy file runs eqy. A row with an .sby file runs SymbiYosys on
# its miter, which instantiates the mutated module's copies as <module>_gold
# and <module>_gate.
set -euo pipefail

id=${1:?usage: prove.sh <mutant id> [task...]}
shift
only=("$@")
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=$root/build/eqy/$id

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n $row ]] || { echo "$id: no such row" >&2; exit 2; }
IFS=$'\t' read -r _ file line old new _ <<<"$row"

# Pristine and mutated copies
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r "$root/rtl" "$work/gold/"
cp -r "$root/rtl" "$work/gate/"
if [[ -f $here/$id.sby ]]; then
  cp "$here/$id.sby" "$here/${id}_miter.sv" "$work/"
else
  cp "$here/$id.eqy" "$work/"
fi

# Apply the row at its line only
python3 - "$work/gate/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if old not in lines[line - 1]:
    sys.exit(f"{path}:{line}: old text not found")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY

cd "$work"
status=0
if [[ -f $id.sby ]]; then
  module=$(basename "$file" .sv)
  sed -i "s/^module $module\$/module ${module}_gold/" "gold/$file"
  sed -i "s/^module $module\$/module ${module}_gate/" "gate/$file"
  if [[ ${#only[@]} -gt 0 ]]; then
    tasks=("${only[@]}")
  else
    mapfile -t tasks < <(sed -n '/^\[tasks\]/,/^\[/{/^[a-z0-9_][a-z0-9_]*$/p}' "$id.sby")
  fi
  sby -f "$id.sby" "${tasks[@]}" || status=$?
  for task in "${tasks[@]}"; do
    [[ -f ${id}_$task/PASS ]] || status=1
  done
else
  eqy -f "$id.eqy" -d out || status=$?
  [[ -f out/PASS ]] || status=1
fi
[[ $status -eq 0 ]] && echo "$id: proved equivalent" || echo "$id: not proved (see $work)"
exit $status
