#!/usr/bin/env bash
# One simulation run as a one-row batch (sim_batch.sh), which builds in about
# half the CPU time of `poppy sim`. Takes the words of `poppy sim`, prints the
# run's output and exits with its status.
set -u
here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
work=$(mktemp -d "${TMPDIR:-/tmp}/csw_run.XXXXXX")
trap 'rm -rf "$work"' EXIT

words=()
plusargs=()
for word in "$@"; do
  case "$word" in
    +*) plusargs+=("$word") ;;
    *) words+=("$word") ;;
  esac
done
echo "run ${plusargs[*]}" > "$work/rows.txt"

bash "$here/sim_batch.sh" "$work/rows.txt" "$work" 1 86400 "${words[@]}"
cat "$work/run.log"
exit "$(cat "$work/run.rc")"
