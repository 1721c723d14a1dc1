#!/usr/bin/env bash
# Line, branch and cover-point figures of a merged Verilator coverage file
# usage: report.sh COVERAGE_DAT FILE_LIST WAIVERS TARGET_PERCENT COVER_POINT...
# COV_ELSEWHERE names files that only a build left out of this run reaches;
# they are reported as not measured here instead of failing.
set -euo pipefail
elsewhere=${COV_ELSEWHERE:-}
dat=$1
list=$2
waivers=$3
target=$4
shift 4

if [ ! -s "$dat" ] || [ ! -f "$list" ] || [ ! -f "$waivers" ]; then
  echo "FAIL coverage data $dat, file list $list or waivers $waivers missing"
  exit 1
fi

# A line is covered when any point on it was hit. The branches are
# Verilator's branch points, both arms of every if and ?:, and the arms of
# every case, which Verilator gives as line points.
# Files that the waivers turn off whole are left out, and the line ranges
# they turn off are dropped from the data too, so the figures hold the
# waivers even for a build that predates one of them.
whole=$(sed -n 's/^coverage_off -file "\([^"]*\)"$/\1/p' "$waivers")
ranges=$(sed -n 's/^coverage_off -file "\([^"]*\)" -lines \([0-9]*\)\(-\([0-9]*\)\)\{0,1\}$/\1 \2 \4/p' "$waivers")
# The list's source files, with those of the lists it takes in with -f
sources=$(awk 'function expand(list, line, word) {
    while ((getline line < list) > 0) {
      if (line ~ /^-f /) { split(line, word, " "); expand(word[2]) }
      else if (line !~ /^[-+]/ && line != "") print line }
    close(list) } BEGIN { expand(ARGV[1]) }' "$list")
files=$(echo "$sources" | while read -r f; do
  skip=0
  for w in $whole; do
    # shellcheck disable=SC2053
    [[ $f == $w ]] && skip=1
  done
  [ $skip = 1 ] || echo "$f"
done)
awk -v target="$target" -v files="$files" -v ranges="$ranges" -v want="$*" -v elsewhere="$elsewhere" '
BEGIN {
  FS = "\001"
  n = split(files, order, "\n")
  for (i = 1; i <= n; i++) listed[order[i]] = 1
  nwant = split(want, wanted, " ")
  nelse = split(elsewhere, else_list, " ")
  for (i = 1; i <= nelse; i++) measured_elsewhere[else_list[i]] = 1
  nr = split(ranges, rl, "\n")
  for (i = 1; i <= nr; i++) {
    split(rl[i], r, " ")
    off_file[i] = r[1]; off_first[i] = r[2] + 0; off_last[i] = (r[3] == "" ? r[2] : r[3]) + 0
  }
  bad = 0
}
/^C / {
  count = $NF
  sub(/^.*'"'"' /, "", count)
  delete kv
  for (i = 2; i <= NF; i++) {
    split($i, pair, "\002")
    kv[pair[1]] = pair[2]
  }
  sub(/'"'"'.*$/, "", kv["h"])
  f = kv["f"]
  if (kv["t"] == "user") {
    cover[kv["o"]] += count
    next
  }
  if (!(f in listed)) next
  for (i = 1; i <= nr; i++) {
    if (f == off_file[i] && kv["l"] + 0 >= off_first[i] && kv["l"] + 0 <= off_last[i]) next
  }
  # A line point names the source lines of its block in S, as a list of
  # lines and ranges
  if (kv["t"] == "line") {
    ns = split(kv["S"] != "" ? kv["S"] : kv["l"], spans, ",")
    for (j = 1; j <= ns; j++) {
      if (split(spans[j], ends, "-") == 1) ends[2] = ends[1]
      for (ln = ends[1] + 0; ln <= ends[2] + 0; ln++) {
        key = f SUBSEP ln
        seen_line[key] = 1
        if (count > 0) hit_line[key] = 1
      }
    }
  }
  if (kv["t"] == "branch" || (kv["t"] == "line" && kv["o"] == "case")) {
    bkey = f SUBSEP kv["l"] SUBSEP kv["n"] SUBSEP kv["o"]
    seen_br[bkey] = 1
    if (count > 0) hit_br[bkey] = 1
  }
}
END {
  for (k in seen_line) { split(k, p, SUBSEP); lines[p[1]]++; if (k in hit_line) lhit[p[1]]++ }
  for (k in seen_br) { split(k, p, SUBSEP); brs[p[1]]++; if (k in hit_br) bhit[p[1]]++ }
  printf "%-40s %15s %15s\n", "file", "lines", "branches"
  for (i = 1; i <= n; i++) {
    f = order[i]
    if (!(f in lines) && (f in measured_elsewhere)) {
      printf "%-40s not measured in this run, only a build it leaves out reaches it\n", f
      continue
    }
    if (!(f in lines)) {
      printf "%-40s no coverage points\n", f
      bad++
      continue
    }
    lp = 100 * lhit[f] / lines[f]
    bp = brs[f] ? 100 * bhit[f] / brs[f] : 100
    flag = (lp < target || bp < target) ? "  below target" : ""
    printf "%-40s %4d/%4d %5.1f%% %4d/%4d %5.1f%%%s\n", f, lhit[f], lines[f], lp,
           bhit[f], brs[f], bp, flag
    tl += lines[f]; tlh += lhit[f]; tb += brs[f]; tbh += bhit[f]
  }
  lp = tl ? 100 * tlh / tl : 0
  bp = tb ? 100 * tbh / tb : 0
  printf "%-40s %4d/%4d %5.1f%% %4d/%4d %5.1f%%\n", "total", tlh, tl, lp, tbh, tb, bp
  if (lp < target) { printf "FAIL line coverage %.1f%% is below %d%%\n", lp, target; bad++ }
  if (bp < target) { printf "FAIL branch coverage %.1f%% is below %d%%\n", bp, target; bad++ }
  for (i = 1; i <= nwant; i++) {
    name = wanted[i]
    if (!(name in cover)) { printf "FAIL cover point %s not in the coverage data\n", name; bad++ }
    else if (cover[name] == 0) { printf "FAIL cover point %s not hit\n", name; bad++ }
    else printf "cover point %-34s hit %d times\n", name, cover[name]
  }
  for (name in cover) {
    listed_want = 0
    for (i = 1; i <= nwant; i++) if (wanted[i] == name) listed_want = 1
    if (!listed_want) printf "cover point %-34s hit %d times (not required)\n", name, cover[name]
  }
  exit bad ? 1 : 0
}' "$dat"
