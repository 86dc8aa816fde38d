#!/usr/bin/env bash
# Run the gate-level cocotb tests of a synthesized build on Verilator
# usage: gate_test.sh BUILD_DIR BENCH FILELIST NETLIST SEED CELL_MODELS...
set -euo pipefail
build=$1; bench=$2; filelist=$3; netlist=$4; seed=$5
shift 5
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build/results.xml"
libdir=$(python3 -m cocotb_tools.config --lib-dir)
share=$(python3 -m cocotb_tools.config --share)

# Build the model of the netlist and the library cells
echo "gate build $bench on Verilator"
if ! verilator -cc --exe -Mdir "$build/obj" --top-module "$bench" \
    --vpi --prefix Vtop -o Vtop "$root/dv/gate/public.vlt" \
    -LDFLAGS "-Wl,-rpath,$libdir -L$libdir -lcocotbvpi_verilator" \
    --timescale 1ns/1ps --timing -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique \
    "$share/lib/verilator/verilator.cpp" -F "$filelist" "$netlist" "$@" \
    >"$build/build.log" 2>&1; then
  echo "Verilator failed on $bench, see $build/build.log"
  tail -n 20 "$build/build.log"
  exit 1
fi
if ! make -s -j "${GATE_BUILD_JOBS:-4}" -C "$build/obj" -f Vtop.mk OPT_FAST=-O1 OPT_SLOW=-O0 \
    >>"$build/build.log" 2>&1; then
  echo "C++ build failed on $bench, see $build/build.log"
  tail -n 20 "$build/build.log"
  exit 1
fi

# Run the exchange from a random initial state of every register and memory
echo "gate run $bench, seed $seed"
export COCOTB_TEST_MODULES=test_gate
export COCOTB_TEST_FILTER=gate_responder_exchange
export COCOTB_TOPLEVEL=$bench
export COCOTB_RESULTS_FILE=$build/results.xml
export COCOTB_RANDOM_SEED=$seed
export COCOTB_TRUST_INERTIAL_WRITES=1
export TOPLEVEL_LANG=verilog
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH="$root/dv/gate:$root/dv:$root/dv/model:${PYTHONPATH:-}"
cd "$build"
set +e
"$build/obj/Vtop" +verilator+seed+"$seed" +verilator+rand+reset+2 >sim.log 2>&1
rc=$?
set -e
[ $rc -eq 0 ] || { echo "Verilator model of $bench exited $rc, see $build/sim.log"; tail -n 20 sim.log; }
python3 "$root/dv/check_results.py" "$build/results.xml" --sim-rc "$rc"
