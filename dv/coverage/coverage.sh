#!/usr/bin/env bash
# =============================================================================
# coverage.sh : coverage runs, merge and RTL summary
# =============================================================================
# Usage: coverage.sh suite BIN RUNDIR LIST KNOWN JOBS "RUNARGS" [LOG2N]
#        coverage.sh unit RUNDIR LOGDIR "NAME BINARY ARGS..." ...
#        coverage.sh report RUNDIR OUTDIR EXCLUSIONS TARGET KNOWN
set -u
here=$(cd "$(dirname "$0")" && pwd)

# -----------------------------------------------------------------------------
# Bench wrapper
# -----------------------------------------------------------------------------

# run_suite.sh starts this script in place of the bench, so each test writes
# its own data file named after its test and seed.
if [[ ${1:-} == +* ]]; then
  name=""
  seed=""
  for arg in "$@"; do
    case $arg in
      +TEST=*) name=${arg#+TEST=} ;;
      +SEED=*) seed=${arg#+SEED=} ;;
    esac
  done
  dat=$COV_DAT_DIR/${name}_${seed}.dat
  if [ -z "$name" ] || [ -z "$seed" ] || [ -e "$dat" ]; then
    echo "coverage: no fresh data file for test '$name' seed '$seed'" >&2
    exit 1
  fi
  exec "$COV_BENCH" "$@" +verilator+coverage+file+"$dat"
fi

# -----------------------------------------------------------------------------
# Top-level suite
# -----------------------------------------------------------------------------

# One pass of the suite with the verdicts of make test. Every entry of the
# list gets a row in runs.txt, and a row without a verdict fails the report.
if [ "$1" = suite ]; then
  bin=$2 rundir=$3 list=$4 known=$5 jobs=$6 runargs=$7 log2n=${8:-}
  export COV_BENCH=$bin COV_DAT_DIR=$rundir
  bash "$here/../scripts/run_suite.sh" "$here/coverage.sh" "$rundir" "$list" "$known" "$jobs" \
    "$runargs" "$log2n" | tee "$rundir/suite.txt"
  status=${PIPESTATUS[0]}

  bash "$here/../scripts/run_suite.sh" --select "$list" "$log2n" | awk '{print $1, $2}' \
    | while read -r name seed; do
      verdict=$(awk -v n="$name" -v s="$seed" \
        '$1 ~ /^(PASS|KNOWN|FAIL)$/ && $2 == n && $3 == "seed" && $4 == s {print $1; exit}' \
        "$rundir/suite.txt")
      echo "${verdict:-NONE} suite $name $seed $rundir/${name}_${seed}.dat"
    done >> "$rundir/runs.txt"
  exit "$status"
fi

# -----------------------------------------------------------------------------
# Unit benches
# -----------------------------------------------------------------------------

# Called by the unit.mk run targets in place of run_unit.sh. Each job runs
# through run_unit.sh on its own, so its exit status is its verdict.
if [ "$1" = unit ]; then
  rundir=$2 logdir=$3
  shift 3
  pids=()
  names=()
  for job in "$@"; do
    read -r name _ <<< "$job"
    bash "$here/../unit/run_unit.sh" "$logdir" \
      "$job +verilator+coverage+file+$rundir/unit_$name.dat" > "$rundir/unit_$name.txt" 2>&1 &
    pids+=($!)
    names+=("$name")
  done

  status=0
  for i in "${!pids[@]}"; do
    name=${names[$i]}
    if wait "${pids[$i]}"; then
      verdict=PASS
    else
      verdict=FAIL
      status=1
    fi
    cat "$rundir/unit_$name.txt"
    echo "$verdict unit $name - $rundir/unit_$name.dat" >> "$rundir/runs.txt"
  done
  exit "$status"
fi

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

if [ "$1" != report ] || [ $# -lt 6 ]; then
  echo "coverage.sh: unknown mode or missing arguments: $*" >&2
  exit 2
fi
rundir=$2 outdir=$3 exclusions=$4 target=$5 known=$6
rm -rf "$outdir"
mkdir -p "$outdir"
bad=0

# Only passing runs are merged, and every one of them must have left data
dats=()
nruns=0
if [ ! -s "$rundir/runs.txt" ]; then
  echo "COVERAGE FAIL: no runs recorded in $rundir/runs.txt"
  exit 1
fi
while read -r verdict kind name seed dat; do
  nruns=$((nruns + 1))
  case $verdict in
    PASS)
      if head -n 1 "$dat" 2>/dev/null | grep -qx '# SystemC::Coverage-3'; then
        dats+=("$dat")
      else
        echo "COVERAGE FAIL: $kind $name $seed passed but left no readable data ($dat)"
        bad=1
      fi
      ;;
    KNOWN | FAIL)
      echo "Not merged, $kind run failed: $name $seed" >> "$outdir/not_merged.txt"
      ;;
    *)
      echo "COVERAGE FAIL: no verdict for $kind run $name $seed"
      bad=1
      ;;
  esac
done < "$rundir/runs.txt"
if [ ${#dats[@]} -eq 0 ]; then
  echo "COVERAGE FAIL: no passing run to merge"
  exit 1
fi
echo "${#dats[@]} of $nruns runs merged"
[ -s "$outdir/not_merged.txt" ] && cat "$outdir/not_merged.txt"

# Merge and lcov export
lcov_run() {
  lcov --config-file "$here/lcovrc" "$@" >> "$outdir/lcov.log" 2>&1 \
    || { tail -5 "$outdir/lcov.log"; echo "COVERAGE FAIL: lcov $*"; exit 1; }
}
if ! { verilator_coverage --write "$outdir/merged.dat" "${dats[@]}" \
  && verilator_coverage --write-info "$outdir/code.info" "$outdir/merged.dat" \
  && verilator_coverage --filter-type user --write-info "$outdir/points.info" "$outdir/merged.dat"; } \
  > "$outdir/merge.log" 2>&1; then
  cat "$outdir/merge.log"
  echo "COVERAGE FAIL: verilator_coverage"
  exit 1
fi

# RTL without the bound checkers, whose cover statements are the only user
# points under rtl/, with the exclusions applied file by file
lcov_run --extract "$outdir/code.info" 'rtl/*' --output-file "$outdir/rtl_all.info"
lcov_run --remove "$outdir/rtl_all.info" 'rtl/sva/*' --output-file "$outdir/rtl_all.info"
excluded=$(grep -v '^\s*#' "$exclusions" | awk -F '\t+' 'NF {print $1}' | sort -u)
lines_found() {
  awk -F : '/^LF:/ {n += $2} END {print n + 0}' "$1"
}
parts=()
for file in $excluded; do
  part="$outdir/part_${file//\//_}.info"
  lcov_run --extract "$outdir/rtl_all.info" "$file" --output-file "$part"
  found=$(lines_found "$part")
  omit=()
  while IFS=$'\t' read -r row_file pattern reason; do
    [ "$row_file" = "$file" ] || continue
    [ -n "$reason" ] || { echo "COVERAGE FAIL: exclusion without a reason: $file $pattern"; exit 1; }

    # lcov accepts a pattern that matches only lines without data, so each
    # pattern must remove at least one line on its own
    lcov_run --extract "$part" "$file" --omit-lines "$pattern" --output-file "$outdir/one.info"
    if [ "$(lines_found "$outdir/one.info")" -ge "$found" ]; then
      echo "COVERAGE FAIL: exclusion matches no line with coverage data: $file $pattern"
      bad=1
    fi
    omit+=(--omit-lines "$pattern")
  done < <(grep -v '^\s*#' "$exclusions" | tr -s '\t')
  lcov_run --extract "$part" "$file" "${omit[@]}" --output-file "$part"
  parts+=(--add-tracefile "$part")
done
# shellcheck disable=SC2086
lcov_run --remove "$outdir/rtl_all.info" $excluded --output-file "$outdir/rtl_rest.info"
lcov_run --add-tracefile "$outdir/rtl_rest.info" "${parts[@]}" --output-file "$outdir/rtl.info"

# Figures and thresholds
lcov --config-file "$here/lcovrc" --list "$outdir/rtl.info" 2>&1 | grep -v '^Message summary\|no messages'
if ! lcov --config-file "$here/lcovrc" --summary "$outdir/rtl.info" \
  --fail-under-lines "$target" --fail-under-branches "$target" > "$outdir/summary.txt" 2>&1; then
  bad=1
fi
cat "$outdir/summary.txt"
grep -q '^  lines\.*: [0-9.]*%' "$outdir/summary.txt" \
  && grep -q '^  branches\.*: [0-9.]*%' "$outdir/summary.txt" \
  || { echo "COVERAGE FAIL: no line or branch figure from lcov"; bad=1; }

# Test plan cover points: a point without hits fails unless it is a known issue
lcov_run --extract "$outdir/points.info" 'dv/coverage/*' --output-file "$outdir/plan.info"
awk -v src="$here/wtt_cov_points.sv" -v known="$known" '
  BEGIN {
    while ((getline row < known) > 0) {
      split(row, field, " ")
      if (row !~ /^#/) listed[field[1]] = 1
    }
    while ((getline row < src) > 0) {
      n++
      if (match(row, /^[ \t]*c_[A-Za-z0-9_]+[ \t]*:/)) {
        label = substr(row, RSTART, RLENGTH)
        gsub(/[ \t:]/, "", label)
      }
      name[n] = label
    }
  }
  # A cover statement over several lines has a DA row on each
  /^DA:/ {
    split(substr($0, 4), da, ",")
    point = name[da[1]]
    if (!(point in hits)) order[++points] = point
    if (da[2] > hits[point]) hits[point] = da[2]
  }
  END {
    for (i = 1; i <= points; i++) {
      point = order[i]
      verdict = hits[point] > 0 ? "HIT" : (point in listed) ? "KNOWN" : "MISS"
      printf "  %-32s %-5s %d\n", point, verdict, hits[point]
      hit += verdict == "HIT"
      missed += verdict == "MISS"
    }
    printf "test plan cover points: %d of %d hit\n", hit, points
    exit (points == 0 || missed > 0)
  }' "$outdir/plan.info" || { echo "COVERAGE FAIL: test plan cover point missed or none found"; bad=1; }

if [ "$bad" -ne 0 ]; then
  echo "COVERAGE FAIL"
  exit 1
fi
echo "COVERAGE PASS"
