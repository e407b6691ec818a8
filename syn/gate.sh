#!/bin/sh
# Usage: syn/gate.sh full|small BUILD_DIR (NETLIST overrides the make synth netlist)
set -eu

size=$1
build=$(realpath -m "$2")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts}"
jobs=${JOBS:-2}

netlist=${NETLIST:-$build/synth_$size/results/asap7/mtoe/top_$size/1_2_yosys.v}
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

# The harness is sized for 32 sessions, so only the full-size netlist runs
# e2e_basic
if [ "$size" != full ]; then
  exit $status
fi

# One file per unit and one for the top wiring
split=$work/split
rm -rf "$split"
python3 "$root/dv/gate/split_netlist.py" "$netlist" "$split"

# Each unit on its own, as a library behind a DPI wrapper module
# Verilator's module inlining does not finish on the whole netlist, with up
# to 35,000 instances of one cell type, so the top-level build must see the
# wrappers only. The C++ is built at -O0, several times faster than -O2 on
# code of this size.
wrappers=""
libraries=""
: > "$work/units.time"
for unit in $(cat "$split/units.txt"); do
  obj=$work/units/$unit
  rm -rf "$obj"
  mkdir -p "$obj"
  /usr/bin/time -a -o "$work/units.time" -f "$unit build_seconds %e peak_process_kb %M" \
    verilator --cc --lib-create "$unit" --top-module "$unit" -Mdir "$obj" --build -j "$jobs" \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O0 \
    "$root/dv/gate/netlist.vlt" "$split/$unit.v" $models $macros > "$obj/build.log" 2>&1 || {
    tail -n 20 "$obj/build.log"
    echo "FAIL: Verilator did not build unit $unit of the netlist"
    exit 1
  }
  wrappers="$wrappers $obj/$unit.sv"
  libraries="$libraries $obj/lib$unit.a"
done
cat "$work/units.time"

# Harness on the top wiring and the unit wrappers
# The bound checkers are left out, because the signals they bind to are
# gone from the netlist.
/usr/bin/time -o "$work/verif_build.time" -f "top build_seconds %e peak_process_kb %M" \
  make -C "$root/dv/tb" tb BUILD="$work/verif" JOBS="$jobs" CHECKERS= COPT=-O0 \
  RTL="$split/mtoe_top.v $wrappers $models $libraries" EXTRA_VFLAGS="$root/dv/gate/netlist.vlt" || {
  echo "FAIL: the Verilator harness did not build on the netlist"
  exit 1
}
cat "$work/verif_build.time"
python3 "$root/dv/scripts/run_tests.py" --tb "$work/verif/mtoe_tb" --out "$work/verif/run" \
  --only e2e_basic --seed 1 --timeout 0 || status=1

exit $status
