#!/bin/sh
# Usage: syn/synth.sh full|small BUILD_DIR
set -eu

size=${1:-full}
build=$(realpath -m "${2:-build/syn}")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts}"

# Yosys-abc hangs under an unset or dumb terminal or a long TMPDIR
case "${TERM:-dumb}" in dumb) TERM=xterm ;; esac
export TERM
export TMPDIR=/tmp

work=$build/synth_$size
mkdir -p "$work"

flow() {
  make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
    MTOE_HOME="$root" MTOE_UNIT=top MTOE_SIZE="$size" MTOE_HIER=1 WORK_HOME="$work" "$@"
}

# Synthesis, one module per unit
start=$(date +%s)
if ! flow synth > "$work/flow.log" 2>&1; then
  tail -n 40 "$work/flow.log"
  echo "FAIL: synthesis, see $work/flow.log"
  exit 1
fi
seconds=$(( $(date +%s) - start ))

results=$work/results/asap7/mtoe/top_$size
reports=$work/reports/asap7/mtoe/top_$size
stat=$reports/synth_stat.txt

# Pre-placement timing
# OpenSTA on the mapped netlist at each corner, with no wire load and an
# ideal clock. It is only an estimate, since placement adds wire delay and
# buffering.
WC_LIB_FILES=$(flow -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
BC_LIB_FILES=$(flow -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
export NETLIST=$results/1_2_yosys.v SDC_FILE=$root/syn/constraint.sdc

for corner in WC BC; do
  if [ $corner = WC ]; then LIB_FILES=$WC_LIB_FILES; else LIB_FILES=$BC_LIB_FILES; fi
  export LIB_FILES CORNER=$corner
  if ! sta -no_init -no_splash -exit "$root/syn/synth_timing.tcl" > "$work/timing_$corner.rpt" 2>&1; then
    tail -n 20 "$work/timing_$corner.rpt"
    echo "FAIL: OpenSTA did not finish at $corner, see $work/timing_$corner.rpt"
    exit 1
  fi
done

# Summary
summary=$work/summary.txt
{
  echo "size $size"
  echo "flow_seconds $seconds"
  awk -f "$root/syn/synth_units.awk" "$stat"
  grep -h -E '^(setup_wns|setup_tns|hold_wns|unit_path) ' "$work/timing_WC.rpt" "$work/timing_BC.rpt"
} > "$summary"
cat "$summary"

for key in total "setup_wns WC" "setup_tns WC" "hold_wns WC" "setup_wns BC" "setup_tns BC" "hold_wns BC"; do
  if ! grep -q "^$key " "$summary"; then
    echo "FAIL: no '$key' figure in $summary"
    exit 1
  fi
done
for unit in $(flow -s print-MTOE_UNITS | sed -n 's/^MTOE_UNITS: //p'); do
  if ! grep -q "^unit $unit " "$summary" || ! grep -q "^unit_path $unit WC " "$summary"; then
    echo "FAIL: no cell count or worst path for unit $unit in $summary"
    exit 1
  fi
done

# The synth target fails when setup misses 3.0 ns at the slow corner. Hold is
# only reported, because the clock is still ideal and layout adds hold buffers.
wns=$(sed -n 's/^setup_wns WC //p' "$summary")
if awk -v wns="$wns" 'BEGIN { exit !(wns < 0) }'; then
  echo "FAIL: setup WNS $wns ps at the slow corner before placement"
  exit 1
fi
echo "PASS: setup WNS $wns ps at the slow corner before placement"
