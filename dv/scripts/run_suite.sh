#!/usr/bin/env bash
# =============================================================================
# run_suite.sh : run top-level tests, print one summary line
# =============================================================================
# Usage: run_suite.sh BIN LOGDIR LIST|"NAME SEED" KNOWN JOBS "RUNARGS" [LOG2N]
#        run_suite.sh --select LIST [LOG2N]
set -u
bin=$1
logdir=$2
list=${3:-}
known=${4:-}
jobs=${5:-1}
runargs=${6:-}
log2n=${7:-}

# An entry tagged +LOG2N=14 belongs to the bench built at that ratio, and an
# untagged one to the bench at 2^10. Given the bench's LOG2N, only its own
# entries run. The tag also reaches the bench, which ignores it.
select_entries() {
  grep -v '^\s*#' "$1" | awk -v n="$2" '
    NF >= 1 {
      if (NF < 2) $2 = 1
      entry = 10
      for (i = 3; i <= NF; i++) if ($i ~ /^\+LOG2N=/) entry = substr($i, 8)
      if (n == "" || entry == n) print
    }'
}

# run_suite.sh --select LIST [LOG2N] prints the entries a run would take
if [ "$bin" = --select ]; then
  select_entries "$logdir" "${list:-}"
  exit
fi

mkdir -p "$logdir"
if [ -f "$list" ]; then
  entries=$(select_entries "$list" "$log2n")
else
  entries=$list
fi
if [ -z "$entries" ]; then
  echo "0 passed, 0 failed"
  exit 0
fi

# Wall time depends on the load of the machine, processor time much less
run_one() {
  local name=$1 seed=$2 log="$logdir/$1_$2.log" start end rc cpu TIMEFORMAT='%U %S'
  shift 2
  start=$(date +%s.%N)
  cpu=$({ time "$bin" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" $runargs "$@" > "$log" 2>&1; } 2>&1)
  rc=$?
  end=$(date +%s.%N)
  awk -v a="$start" -v b="$end" 'BEGIN {printf "WALL %.2f\n", b - a}' >> "$log"
  echo "$cpu" | awk '{printf "CPU %.2f\n", $1 + $2}' >> "$log"
  echo "EXIT $rc" >> "$log"
}
export -f run_one
export bin logdir runargs
echo "$entries" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"'

passed=0
failed=0
blocking=0
while read -r name seed _; do
  [ -z "$name" ] && continue
  log="$logdir/${name}_${seed}.log"
  wall=$(awk '/^WALL/ {printf "%.1f", $2}' "$log")
  cpu=$(awk '/^CPU/ {printf "%.1f", $2}' "$log")
  if grep -q "^EXIT 0$" "$log" && grep -q "^TEST $name SEED $seed PASS$" "$log"; then
    passed=$((passed + 1))
    echo "PASS  $name seed $seed (${wall} s, processor ${cpu} s)"
  else
    failed=$((failed + 1))
    reason=$(awk -v n="$name" -v ns="$name@$seed" '$1 == n || $1 == ns {$1 = ""; sub(/^ /, ""); print; exit}' \
      "$known" 2>/dev/null)
    if [ -n "$reason" ]; then
      echo "KNOWN $name seed $seed (${wall} s, processor ${cpu} s): $reason"
    else
      blocking=$((blocking + 1))
      echo "FAIL  $name seed $seed (${wall} s, processor ${cpu} s), log $log"
    fi
  fi
done <<< "$entries"
echo "$passed passed, $failed failed"
[ "$blocking" -eq 0 ]
