#!/usr/bin/env bash
# =============================================================================
# run.sh : OpenROAD flow for wtt_core, synthesis or layout
# =============================================================================
set -euo pipefail
stage=$1
out=$(mkdir -p "$2" && cd "$2" && pwd)
repo=$(cd "$(dirname "$0")/.." && pwd)
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "FLOW_HOME does not point at the OpenROAD flow" >&2; exit 1; }
command -v openroad >/dev/null || { echo "missing tool: openroad" >&2; exit 1; }
export TMPDIR=/tmp

flow() {
  make -C "$out" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
    WORK_HOME="$out" NUM_CORES="$(nproc)" "$@"
}

case $stage in
  synth)
    flow synth
    flow run RUN_SCRIPT="$repo/syn/timing.tcl" RUN_LOG_NAME_STEM=timing | tee "$out/timing.rpt"
    python3 "$repo/syn/report.py" "$out"
    ;;
  pnr)
    flow
    python3 "$repo/syn/report.py" "$out"
    ;;
  *)
    echo "usage: run.sh synth|pnr OUTDIR" >&2
    exit 2
    ;;
esac
