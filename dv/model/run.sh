#!/bin/sh
# =============================================================================
# run.sh : generate, build and run the Murphi models
# =============================================================================

set -eu

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
mkdir -p "$out"
status=0

# -----------------------------------------------------------------------------
# One run: name, model, constant, value, expected text ("" = must pass)
# -----------------------------------------------------------------------------

run() {
  name=$1
  model=$2
  const=$3
  value=$4
  expect=$5

  src="$out/$name.m"
  sed "s/^\(  $const *: *\)[0-9][0-9]*;/\1$value;/" "$here/$model.m" >"$src"

  # Expected failures run on one thread so the trace is a shortest one
  if [ -z "$expect" ]; then
    threads=0
  else
    threads=1
  fi
  rumur --quiet --pack-state off --threads "$threads" \
    --set-capacity 1000000000 --output "$out/$name.c" "$src"
  cc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

  start=$(date +%s)
  "$out/$name" >"$out/$name.log" 2>&1 || true
  seconds=$(($(date +%s) - start))
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$out/$name.log")

  if [ -z "$expect" ]; then
    if grep -q "No error found" "$out/$name.log"; then
      result=pass
    else
      result=FAIL
      status=1
    fi
  elif grep -q "$expect" "$out/$name.log"; then
    result="fails as expected"
  else
    result="FAIL (expected: $expect)"
    status=1
  fi
  printf '%-26s %12s states %5s s  %s\n' "$name" "${states:-?}" "$seconds" "$result"
}

# -----------------------------------------------------------------------------
# Models, then the counterexample and planted-fault variants
# -----------------------------------------------------------------------------

run msg             wtt_xchg_msg   Mutant    0 ""
run table           wtt_xchg_table Mutant    0 ""
run msg_no_quiet    wtt_xchg_msg   QuietRule 0 "SYNC stamp for an entry that has t2"
run msg_corrupt     wtt_xchg_msg   Corrupt   1 "record mixes exchanges"
run msg_fault1      wtt_xchg_msg   Mutant    1 "record mixes exchanges"
run msg_fault2      wtt_xchg_msg   Mutant    2 "entry is one exchange"
run msg_fault3      wtt_xchg_msg   Mutant    3 "DELAY_REQ outside the extension window"
run table_fault1    wtt_xchg_table Mutant    1 "servo uses a record of an old epoch"
run table_fault2    wtt_xchg_table Mutant    2 "arithmetic starts on a freed entry"
run table_fault3    wtt_xchg_table Mutant    3 "entry changed under the arithmetic"
run table_fault4    wtt_xchg_table Mutant    4 "current-epoch stamps"

exit $status
