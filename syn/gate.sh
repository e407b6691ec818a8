#!/bin/sh
# Usage: syn/gate.sh full|small BUILD_DIR
set -eu

size=$1
build=$(realpath -m "$2")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts}"
jobs=${JOBS:-2}

netlist=$build/synth_$size/results/asap7/mtoe/top_$size/1_2_yosys.v
if [ ! -f "$netlist" ]; then
  echo "FAIL: no netlist $netlist, run make synth first"
  exit 1
fi

work=$build/gate_$size
mkdir -p "$work"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models="$(ls "$cells"/asap7sc7p5t_*_RVT_*.v | tr "\n" " ")$cells/empty.v"
macros=$(sed "s|^|$root/|" "$root/dv/macros/macros.f" | tr "\n" " ")

if [ "$size" = small ]; then
  params="-Preset_x_tb.SESSIONS=8 -Preset_x_tb.SESSION_W=3"
else
  params=""
fi
status=0

# Reset from X in Icarus
iverilog -g2005 -I"$root/rtl" $params -s reset_x_tb -o "$work/reset_x.vvp" \
  "$root/dv/gate/reset_x_tb.v" "$netlist" $models $macros > "$work/iverilog.log" 2>&1 || {
  tail -n 20 "$work/iverilog.log"
  echo "FAIL: Icarus did not compile the netlist"
  exit 1
}
vvp -n "$work/reset_x.vvp" > "$work/reset_x.log" 2>&1 || true
tail -n 12 "$work/reset_x.log"
grep -q '^PASS' "$work/reset_x.log" || status=1

# One top-level test in the Verilator harness
# The harness is sized for 32 sessions, so only the full-size netlist runs
# it. The units are verilated apart (dv/gate/netlist.vlt), and the C++ is
# built at -O0, which compiles several times faster than -O2.
if [ "$size" = full ]; then
  /usr/bin/time -o "$work/verif_build.time" -f "build_seconds %e peak_process_kb %M" \
    make -C "$root/dv/tb" tb BUILD="$work/verif" JOBS="$jobs" CHECKERS= COPT=-O0 \
    RTL="$netlist $models $macros" EXTRA_VFLAGS="--hierarchical $root/dv/gate/netlist.vlt" || {
    echo "FAIL: the Verilator harness did not build on the netlist"
    exit 1
  }
  cat "$work/verif_build.time"
  python3 "$root/dv/scripts/run_tests.py" --tb "$work/verif/mtoe_tb" --out "$work/verif/run" \
    --only e2e_basic --seed 1 --timeout 0 || status=1
fi

exit $status
