#!/usr/bin/env bash
# =============================================================================
# coverage.sh : coverage runs, merge and RTL summary
# =============================================================================
# Usage: coverage.sh run BIN RUNDIR LIST KNOWN JOBS "RUNARGS"
#        coverage.sh unit RUNDIR JOBS LOGDIR "NAME BINARY ARGS..." ...
#        coverage.sh report RUNDIR OUTDIR EXCLUSIONS TARGET SRCROOT
set -u
here=$(dirname "$0")

# -----------------------------------------------------------------------------
# Runs: one coverage file per test, verdicts from the suite runner
# -----------------------------------------------------------------------------

if [ "$1" = run ]; then
  bin=$2 rundir=$3 list=$4 known=$5 jobs=$6 runargs=$7
  run_cov() {
    bash "$here/../scripts/run_suite.sh" "$bin" "$rundir" "$*" "$known" 1 \
      "$runargs +verilator+coverage+file+$rundir/$1_$2.dat" | head -n 1
  }
  export -f run_cov
  export here bin rundir known runargs
  grep -v '^\s*#' "$list" | awk 'NF >= 1 {if (NF < 2) $2 = 1; print}' \
    | xargs -P "$jobs" -L 1 bash -c 'run_cov "$0" "$@"' | sort | tee -a "$rundir/verdicts.txt"
  exit 0
fi

if [ "$1" = unit ]; then
  rundir=$2 jobs=$3 logdir=$4
  shift 4
  for job in "$@"; do
    read -r name _ <<< "$job"
    printf '%s +verilator+coverage+file+%s/unit_%s.dat\0' "$job" "$rundir" "$name"
  done | xargs -0 -P "$jobs" -n 1 bash "$here/../unit/run_unit.sh" "$logdir" \
    | sed 's/^/unit: /' | sort | tee -a "$rundir/verdicts.txt"
  exit 0
fi

# -----------------------------------------------------------------------------
# Report: merge, annotate, summarize rtl/ without rtl/sva/
# -----------------------------------------------------------------------------

rundir=$2 outdir=$3 exclusions=$4 target=$5 srcroot=${6:-.}
mkdir -p "$outdir"
shopt -s nullglob
dats=("$rundir"/*.dat)
if [ ${#dats[@]} -eq 0 ]; then
  echo "COVERAGE FAIL: no coverage files in $rundir"
  exit 1
fi

verilator_coverage --write "$outdir/merged.dat" "${dats[@]}" > "$outdir/merge.log" 2>&1 \
  || { cat "$outdir/merge.log"; echo "COVERAGE FAIL: merge"; exit 1; }
verilator_coverage --write-info "$outdir/merged.info" "$outdir/merged.dat" >> "$outdir/merge.log" 2>&1
rm -rf "$outdir/annotated"
verilator_coverage --annotate "$outdir/annotated" --annotate-min 1 "$outdir/merged.dat" \
  >> "$outdir/merge.log" 2>&1

awk -v target="$target" -v runs="${#dats[@]}" -v verdicts="$rundir/verdicts.txt" \
  -v excl="$exclusions" -v outdir="$outdir" -v srcroot="$srcroot" -f /dev/stdin "$outdir/merged.dat" <<'AWK'
function fail(msg) { print "COVERAGE FAIL: " msg; bad = 1 }
function pct(h, t) { return t ? 100.0 * h / t : 100.0 }

BEGIN {
  FS = "\001"
  # exclusions: FILE:LINE | source text on that line | point kinds or all | reason
  while ((getline row < excl) > 0) {
    if (row ~ /^[[:space:]]*(#|$)/) continue
    n = split(row, part, /[[:space:]]*\|[[:space:]]*/)
    split(part[1], loc, ":")
    file = loc[1]; hint = loc[2] + 0; text = part[2]; kinds = part[3]; reason = part[4]
    if (n < 4 || reason == "" || text == "" || kinds == "") {
      fail("exclusion without text, kinds or reason: " row)
      continue
    }
    # the line nearest the hint that holds the text, so edits above it do not stale it
    best = 0; line = 0
    while ((getline src < (srcroot "/" file)) > 0) {
      line++
      if (index(src, text) && (best == 0 || (line - hint)^2 < (best - hint)^2)) best = line
    }
    close(srcroot "/" file)
    if (best == 0) { fail("stale exclusion, text not found: " row); continue }
    excluded[file SUBSEP best] = " " kinds " "
    nexcl++
    excl_list[nexcl] = file ":" best " [" kinds "] " reason
  }
}

{
  rec = $0
  sub(/^C '/, "", rec)
  count = rec; sub(/.*' /, "", count)
  sub(/' [0-9]+$/, "", rec)
  n = split(rec, field, "\001")
  delete kv
  for (i = 2; i <= n; i++) {
    split(field[i], pair, "\002")
    kv[pair[1]] = pair[2]
  }
  f = kv["f"]; l = kv["l"]; t = kv["t"]; o = kv["o"]
  if (t == "user") {
    name = f SUBSEP o
    if (!(name in cover)) { ncover++; cover_order[ncover] = name; cover_file[name] = f; cover_name[name] = o }
    cover[name] += count
    next
  }
  if (f !~ /^rtl\// || f ~ /^rtl\/sva\//) next
  if (!(f in seen_file)) { seen_file[f] = 1; nfile++; files[nfile] = f }
  key = f SUBSEP l SUBSEP kv["n"] SUBSEP o
  point_hits[key] += count
  point_file[key] = f; point_line[key] = l; point_kind[key] = o
}

END {
  for (key in point_hits) {
    f = point_file[key]; l = point_line[key]; o = point_kind[key]
    if ((f SUBSEP l) in excluded &&
        (excluded[f SUBSEP l] == " all " || index(excluded[f SUBSEP l], " " o " "))) {
      excl_used[f SUBSEP l] = 1
      excl_points++
      if (point_hits[key] > 0) fail("excluded point was reached: " f ":" l " " o)
      print f, l, o, point_hits[key] | ("sort -k1,1 -k2,2n > " outdir "/excluded_points.txt")
      continue
    }
    lk = f SUBSEP l
    if (!(lk in line_total)) { line_total[lk] = 1; lines_all[f]++ }
    if (point_hits[key] > 0 && !(lk in line_hit)) { line_hit[lk] = 1; lines_hit[f]++ }
    if (o ~ /^(if|else|elsif|case|cond_then|cond_else)$/) {
      br_all[f]++
      if (point_hits[key] > 0) br_hit[f]++
    }
    if (point_hits[key] == 0) print f, l, o | ("sort -k1,1 -k2,2n -k3,3 -u > " outdir "/missed_points.txt")
  }

  printf "Coverage of rtl/ (rtl/sva/ and testbench excluded), %d run(s) merged\n\n", runs
  printf "%-30s %15s %8s %15s %8s\n", "file", "lines hit/all", "lines", "branches", "branch"
  # least covered first, by lines and then branches
  sorter = "sort -n | cut -c21-"
  for (i = 1; i <= nfile; i++) {
    f = files[i]
    printf "%09.4f %09.4f %-30s %7d/%-7d %7.1f%% %7d/%-7d %7.1f%%\n",
      pct(lines_hit[f], lines_all[f]), pct(br_hit[f], br_all[f]), f, lines_hit[f], lines_all[f],
      pct(lines_hit[f], lines_all[f]), br_hit[f], br_all[f], pct(br_hit[f], br_all[f]) | sorter
    tl += lines_all[f]; hl += lines_hit[f]; tb += br_all[f]; hb += br_hit[f]
  }
  close(sorter)
  if (tl == 0) fail("no RTL line points in the merged data")
  if (tb == 0) fail("no RTL branch points in the merged data")
  printf "%-30s %7d/%-7d %7.1f%% %7d/%-7d %7.1f%%\n", "TOTAL", hl, tl, pct(hl, tl), hb, tb, pct(hb, tb)
  printf "Listed files without coverage points:"
  while ((getline src < (srcroot "/rtl/wtt.f")) > 0) if (!(src in seen_file)) printf " %s", src
  printf "\n"

  close("sort -k1,1 -k2,2n > " outdir "/excluded_points.txt")
  printf "\nExclusions (%d lines, %d points)\n", nexcl, excl_points
  for (i = 1; i <= nexcl; i++) print "  " excl_list[i]
  for (k in excluded) if (!(k in excl_used)) {
    split(k, u, SUBSEP); fail("exclusion matches no coverage point: " u[1] ":" u[2])
  }

  printf "\nTest plan cover points (dv/coverage)\n"
  for (i = 1; i <= ncover; i++) {
    name = cover_order[i]
    if (cover_file[name] !~ /^dv\/coverage\//) continue
    printf "  %-32s %s %d\n", cover_name[name], ((cover[name] > 0) ? "HIT " : "MISS"), cover[name]
    nplan++
    if (cover[name] > 0) chit++
  }
  if (nplan == 0) fail("no test plan cover points in the merged data")
  printf "  %d of %d hit\n", chit, nplan
  printf "\nOther cover points (checkers)\n"
  for (i = 1; i <= ncover; i++) {
    name = cover_order[i]
    if (cover_file[name] ~ /^dv\/coverage\//) continue
    printf "  %-32s %s %d  %s\n", cover_name[name], ((cover[name] > 0) ? "HIT " : "MISS"),
      cover[name], cover_file[name]
  }

  printf "\nTest runs\n"
  while ((getline v < verdicts) > 0) { print "  " v; nv++ }
  if (nv == 0) fail("no test verdicts")

  close("sort -k1,1 -k2,2n -k3,3 -u > " outdir "/missed_points.txt")
  printf "\nPoints never reached (file, line, kind): %s/missed_points.txt\n", outdir

  lp = pct(hl, tl); bp = pct(hb, tb)
  printf "\nTOTAL lines %.1f%%, branches %.1f%%, target %d%%, test plan cover points hit %d of %d\n", lp, bp, target, chit, nplan
  if (lp < target) fail(sprintf("line coverage %.1f%% below %d%%", lp, target))
  if (bp < target) fail(sprintf("branch coverage %.1f%% below %d%%", bp, target))
  if (!bad) print "COVERAGE PASS"
  exit bad
}
AWK
