#!/bin/sh
# Usage: syn/pnr.sh UNIT full|small BUILD_DIR
set -eu

unit=$1
size=$2
build=$(realpath -m "$3")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts}"
cores=${NUM_CORES:-4}

# Yosys-abc hangs under an unset or dumb terminal or a long TMPDIR
case "${TERM:-dumb}" in dumb) TERM=xterm ;; esac
export TERM
export TMPDIR=/tmp

work=$build/${unit}_$size
mkdir -p "$work"

flow() {
  make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
    MTOE_HOME="$root" MTOE_UNIT="$unit" MTOE_SIZE="$size" WORK_HOME="$work" \
    NUM_CORES="$cores" "$@"
}

# Layout
start=$(date +%s)
if ! flow finish > "$work/flow.log" 2>&1; then
  tail -n 40 "$work/flow.log"
  echo "FAIL: $unit $size layout flow, see $work/flow.log"
  exit 1
fi
echo "flow_seconds $(( $(date +%s) - start ))" > "$work/flow_time.txt"

# Timing at each corner
if ! flow run RUN_SCRIPT="$root/syn/corners.tcl" RUN_LOG_NAME_STEM=6_corners \
    > "$work/corners.log" 2>&1; then
  tail -n 20 "$work/corners.log"
  echo "FAIL: $unit $size corner timing, see $work/corners.log"
  exit 1
fi

"$root/syn/pnr_table.py" "$work"
