#!/usr/bin/env bash
# Prove one mutant row equivalent with eqy: ./prove.sh M14
set -euo pipefail

id=${1:?usage: prove.sh <mutant id>}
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
cp "$here/$id.eqy" "$work/"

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
eqy -f "$id.eqy" -d out || status=$?
[[ -f out/PASS ]] || status=1
[[ $status -eq 0 ]] && echo "$id: proved equivalent" || echo "$id: not proved (see $work/out)"
exit $status
