#!/usr/bin/env bash
# =============================================================================
# run_unit.sh : run unit-test binaries in parallel, one verdict line each
# =============================================================================
# Usage: run_unit.sh LOGDIR "NAME BINARY ARGS..." ...
set -u
logdir=$1
shift
mkdir -p "$logdir"

pids=()
names=()
for job in "$@"; do
  read -r name bin args <<< "$job"
  # shellcheck disable=SC2086
  "$bin" $args > "$logdir/$name.log" 2>&1 &
  pids+=($!)
  names+=("$name")
done

failed=0
for i in "${!pids[@]}"; do
  wait "${pids[$i]}"
  rc=$?
  log="$logdir/${names[$i]}.log"
  if [ $rc -eq 0 ] && grep -q '^PASS' "$log" && ! grep -qE '^FAIL|%Error' "$log"; then
    grep '^PASS' "$log"
  else
    failed=1
    echo "FAIL ${names[$i]} (exit $rc, log $log)"
    grep -m 6 -E '^ERROR|^FAIL|%Error' "$log" | sed 's/^/  /'
  fi
done
exit $failed
