#!/usr/bin/env bash
# =============================================================================
# coverage.sh : coverage runs, merge and RTL summary
# =============================================================================
# Usage: coverage.sh suite BIN RUNDIR LIST KNOWN JOBS "RUNARGS"
#        coverage.sh unit RUNDIR LOGDIR "NAME BINARY ARGS..." ...
#        coverage.sh report RUNDIR OUTDIR EXCLUSIONS TARGET SRCROOT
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
  bin=$2 rundir=$3 list=$4 known=$5 jobs=$6 runargs=$7
  export COV_BENCH=$bin COV_DAT_DIR=$rundir
  bash "$here/../scripts/run_suite.sh" "$here/coverage.sh" "$rundir" "$list" "$known" "$jobs" \
    "$runargs" | tee "$rundir/suite.txt"
  status=${PIPESTATUS[0]}

  grep -v '^\s*#' "$list" | awk 'NF >= 1 {if (NF < 2) $2 = 1; print $1, $2}' \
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
rundir=$2 outdir=$3 exclusions=$4 target=$5 srcroot=$6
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

# Merge, lcov export and annotated sources
verilator_coverage --write "$outdir/merged.dat" "${dats[@]}" > "$outdir/merge.log" 2>&1 \
  && verilator_coverage --write-info "$outdir/merged.info" "$outdir/merged.dat" \
    >> "$outdir/merge.log" 2>&1 \
  && verilator_coverage --annotate "$outdir/annotated" --annotate-min 1 "$outdir/merged.dat" \
    >> "$outdir/merge.log" 2>&1
if [ $? -ne 0 ]; then
  cat "$outdir/merge.log"
  echo "COVERAGE FAIL: verilator_coverage"
  exit 1
fi

awk -v target="$target" -v merged="${#dats[@]}" -v nruns="$nruns" -v excl="$exclusions" \
  -v outdir="$outdir" -v srcroot="$srcroot" -v info="$outdir/merged.info" \
  -f "$here/coverage_report.awk" "$outdir/merged.dat" || bad=1
[ -s "$outdir/not_merged.txt" ] && cat "$outdir/not_merged.txt"

if [ "$bad" -ne 0 ]; then
  echo "COVERAGE FAIL"
  exit 1
fi
echo "COVERAGE PASS"
