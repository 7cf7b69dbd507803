#!/usr/bin/env bash
# =============================================================================
# run.sh : run every SymbiYosys proof and cover task
# =============================================================================
set -uo pipefail
export TMPDIR=/tmp

out="${1:?usage: run.sh <build folder> [apb_slave]}"
mkdir -p "$out"
out="$(cd "$out" && pwd)"
cd "$(dirname "$0")"

# name, file, task, size
proofs=(
  "handshake  wtt_handshake.sby  prove Width 8, two free clocks"
  "handshake  wtt_handshake.sby  bounds Width 8, two free clocks"
  "handshake  wtt_handshake.sby  cover Width 8, two free clocks"
  "regs_fifo  wtt_regs_fifo.sby  prove Depth 8"
  "regs_fifo  wtt_regs_fifo.sby  cover Depth 8"
  "xchg_slave wtt_xchg_slave.sby prove 4 slots"
  "xchg_slave wtt_xchg_slave.sby cover 4 slots"
  "xchg_master wtt_xchg_master.sby prove queue depth 4, sync interval from 2^0"
  "xchg_master wtt_xchg_master.sby cover queue depth 4, sync interval from 2^0"
  "framer_tx  wtt_framer_tx.sby  prove full widths"
  "framer_tx  wtt_framer_tx.sby  cover full widths"
  "timebase   wtt_timebase.sby   prove full widths"
  "timebase   wtt_timebase.sby   cover full widths"
)

# The APB slave proof runs alone (make formal-apb) until its cost in the
# two-core CI run has been measured
if [ "${2:-}" = apb_slave ]; then
  proofs=(
    "apb_slave  wtt_apb_slave.sby  prove both crossings, pclk at most clk/2"
    "apb_slave  wtt_apb_slave.sby  late  both crossings, pclk at clk/2, storage answer after 5 cycles"
    "apb_slave  wtt_apb_slave.sby  bounds both crossings, pclk at most clk/2"
    "apb_slave  wtt_apb_slave.sby  cover both crossings, pclk at most clk/2"
  )
fi

failed=0
for line in "${proofs[@]}"; do
  read -r name file task size <<<"$line"
  dir="$out/${name}_${task}"
  log="$out/${name}_${task}.log"
  start=$(date +%s)
  # Each solver process may use 300 s of processor time, so that a loaded
  # machine does not turn a proof into a time-out. The wall-clock limit only
  # catches a hang.
  timeout 1800 bash -c 'ulimit -t 300; exec sby -f -d "$1" "$2" "$3"' _ "$dir" "$file" "$task" >"$log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))

  # mode and depth as run
  depth=$(grep -E "^(${task}: )?depth " "$file" | awk '{print $NF}' | head -n 1)
  if grep -q "successful proof by k-induction" "$log"; then
    mode="k-induction, k = $depth, unbounded"
  elif grep -q "abc pdr) returned PASS" "$log"; then
    mode="abc pdr, unbounded"
  elif [ "$task" = cover ]; then
    mode="cover, every point reached within depth ${depth:-20}"
  else
    mode="$task, depth ${depth:-20}"
  fi

  # only an explicit PASS counts, undecided is a failure
  status=$(head -n 1 "$dir/status" 2>/dev/null | cut -d' ' -f1)
  if [ "$code" -eq 0 ] && [ "$status" = "PASS" ]; then
    result=PASS
  else
    result=FAIL
    failed=1
    mode="$task, status ${status:-none}"
  fi
  printf '%s %-11s %-5s %4ss  %s (%s)\n' "$result" "$name" "$task" "$seconds" "$mode" "$size"
  if [ "$result" = FAIL ]; then
    grep -E "failed assertion|unreached cover|DONE" "$log" | sed 's/^/     /'
  fi
done

exit "$failed"
