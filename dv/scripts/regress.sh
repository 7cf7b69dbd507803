#!/usr/bin/env bash
# =============================================================================
# regress.sh : full regression outside the per-landing CI
# =============================================================================
# Usage: regress.sh BUILD JOBS LIST
set -uo pipefail
build=$1
jobs=$2
list=$3
mkdir -p "$build/regress"
out=$build/regress
commit=$(git rev-parse --short HEAD 2> /dev/null || echo unknown)
git diff --quiet HEAD 2> /dev/null || commit="$commit with local changes"
started=$(date +%s)
echo "regression of commit $commit, $jobs jobs"

# lcov installs like rumur for make model; any other missing tool fails here
command -v lcov > /dev/null || { apt-get update -qq && apt-get install -y -qq lcov > /dev/null; }
for tool in verilator verilator_coverage lcov yosys sby python3; do
  command -v "$tool" > /dev/null || { echo "missing tool: $tool"; exit 1; }
done

# Runs a command, logs it and keeps its verdict
failed=""
run_step() {
  local name=$1 begin
  shift
  begin=$(date +%s)
  echo "=== $name"
  if "$@" > "$out/$name.out" 2>&1; then
    echo "$name passed in $(($(date +%s) - begin)) s"
  else
    echo "$name FAILED in $(($(date +%s) - begin)) s, log $out/$name.out"
    failed="$failed $name"
  fi
}

step() {
  local name=$1
  shift
  run_step "$name" make --no-print-directory BUILD="$build" "$@"
}

# =============================================================================
# Steps
# =============================================================================

# make coverage runs the unit benches and every entry of the list at 2^10
# once, on the coverage builds, with the verdicts of make test. The entries
# tagged +LOG2N=14, lock_full_ratio among them, follow on the full-ratio bench.
rm -rf "$build/dv_logs_n14"
step coverage coverage TEST_LIST="$list" DV_JOBS="$jobs" UNIT_JOBS="$jobs"
if [ -n "$(bash dv/scripts/run_suite.sh --select "$list" 14)" ]; then
  step suite-n14 suite LOG2N=14 TEST_LIST="$list" DV_JOBS="$jobs"
else
  echo "no entry of $list is tagged +LOG2N=14"
fi
# The mutant copies build in folders of their own, so neither BUILD nor the
# other settings of this make may reach them through MAKEFLAGS
run_step mutants env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u BUILD -u TEST_LIST -u DV_SELECT \
  make --no-print-directory mutants \
  MUTANTS="${MUTANTS:-}" MUTANT_JOBS="$jobs" DV_JOBS="$jobs" UNIT_JOBS="$jobs"

# Every exchange log of the closed-loop tests
logs=$(ls "$build"/cov_runs_n10/*.csv "$build"/dv_logs_n14/*.csv 2> /dev/null | tr '\n' ' ')
if [ -n "$logs" ]; then
  step loop-check loop-check LOOP_LOGS="$logs"
else
  echo "loop-check FAILED: no exchange log"
  failed="$failed loop-check"
fi

# =============================================================================
# Figures
# =============================================================================

echo "=== figures"
grep -hE '^(FAIL|KNOWN) ' "$out/coverage.out" "$out/suite-n14.out" 2> /dev/null
grep -hE '^[0-9]+ passed, [0-9]+ failed' "$out/coverage.out" "$out/suite-n14.out" 2> /dev/null \
  | sed 's/^/tests: /'
grep -hE '^  (lines|branches)\.*:|^test plan cover points|^COVERAGE' "$out/coverage.out" 2> /dev/null
grep -h '^mutants:' "$out/mutants.out" 2> /dev/null
grep -hE '^(PASS|FAIL) loop' "$out/loop-check.out" 2> /dev/null
echo "commit $commit, $(($(date +%s) - started)) s"
if [ -n "$failed" ]; then
  echo "REGRESSION FAILED:$failed"
  exit 1
fi
echo "REGRESSION PASSED"
