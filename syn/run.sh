#!/usr/bin/env bash
# =============================================================================
# run.sh : OpenROAD flow for wtt_core, synthesis or unit layout
# =============================================================================
set -euo pipefail
stage=$1
out=$(mkdir -p "$2" && cd "$2" && pwd)
repo=$(cd "$(dirname "$0")/.." && pwd)
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "FLOW_HOME does not point at the OpenROAD flow" >&2; exit 1; }
command -v openroad >/dev/null || { echo "missing tool: openroad" >&2; exit 1; }
export TMPDIR=/tmp

# Units laid out alone, smallest first. The exchange engine is laid out
# whole, so the paths between its master, table, arithmetic and counters
# are placed and routed too.
units=${UNITS:-wtt_pps_event wtt_merger wtt_timebase wtt_framer wtt_ddmtd wtt_servo wtt_regs wtt_exchange}
cores=${PNR_CORES:-$(nproc)}

flow() {
  local dir=$1
  shift
  make -C "$dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
    WORK_HOME="$dir" NUM_CORES="$cores" "$@"
}

# Sign-off reads the project SDC beside the layout, because its timestamp
# checks take their registers and budget from it
signoff() {
  local unit=$1
  cp "$repo/syn/constraints.sdc" "$out/$unit/results/asap7/$unit/base/signoff.sdc"
  SIGNOFF_SDC=signoff.sdc flow "$out/$unit" UNIT="$unit" run RUN_SCRIPT="$repo/syn/signoff.tcl" \
    RUN_LOG_NAME_STEM=signoff > "$out/$unit/signoff.rpt" 2>&1
}

case $stage in
  synth)
    flow "$out" synth
    flow "$out" run RUN_SCRIPT="$repo/syn/timing.tcl" RUN_LOG_NAME_STEM=timing | tee "$out/timing.rpt"
    python3 "$repo/syn/report.py" synth "$out"
    ;;
  pnr)
    for unit in $units; do
      mkdir -p "$out/$unit"
      start=$(date +%s)
      if flow "$out/$unit" UNIT="$unit" > "$out/$unit/flow.log" 2>&1 && signoff "$unit"; then
        echo "$unit flow done in $(( $(date +%s) - start )) s"
      else
        echo "$unit flow failed after $(( $(date +%s) - start )) s, log $out/$unit/flow.log"
      fi
    done
    python3 "$repo/syn/report.py" pnr "$out" $units
    ;;
  signoff)
    # Times each routed unit again against the current SDC, without a new
    # layout
    for unit in $units; do
      [ -f "$out/$unit/results/asap7/$unit/base/6_final.odb" ] \
        || { echo "$unit has no routed layout in $out" >&2; exit 1; }
      signoff "$unit" || echo "$unit signoff failed, log $out/$unit/signoff.rpt"
    done
    python3 "$repo/syn/report.py" pnr "$out" $units
    ;;
  *)
    echo "usage: run.sh synth|pnr|signoff OUTDIR" >&2
    exit 2
    ;;
esac
