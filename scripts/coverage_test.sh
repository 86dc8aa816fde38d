#!/usr/bin/env bash
# Run one cocotb testbench on Verilator with line, branch and cover-point counters
# usage: coverage_test.sh BUILD_DIR TEST [SEED]
set -euo pipefail
build=$1; test=$2; seed=${3:-1}
root=$(cd "$(dirname "$0")/.." && pwd)
testdir=$root/dv/tests/$test
mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build/results.xml" "$build/coverage.dat"
libdir=$(python3 -m cocotb_tools.config --lib-dir)
share=$(python3 -m cocotb_tools.config --share)

# Add the core cover points wherever the test elaborates the core
extra=()
sources=$(python3 "$root/scripts/flist.py" "$testdir/files.f")
if grep -q '/rtl/top/swr_core\.sv$' <<<"$sources"; then
  extra+=("$root/rtl/checkers/swr_core_cov.sv")
fi

# Build the model
echo "coverage build $test"
if ! verilator -cc --exe -Mdir "$build/obj" --top-module "tb_$test" \
    --vpi --public-flat-rw --prefix Vtop -o Vtop \
    -LDFLAGS "-Wl,-rpath,$libdir -L$libdir -lcocotbvpi_verilator" \
    --timescale 1ns/1ps --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style \
    "$share/lib/verilator/verilator.cpp" -F "$testdir/files.f" "${extra[@]}" \
    >"$build/build.log" 2>&1; then
  echo "Verilator failed on $test, see $build/build.log"
  tail -n 20 "$build/build.log"
  exit 1
fi
if ! make -s -j "${COV_BUILD_JOBS:-2}" -C "$build/obj" -f Vtop.mk \
    OPT_FAST=-O1 OPT_SLOW=-O0 >>"$build/build.log" 2>&1; then
  echo "C++ build failed on $test, see $build/build.log"
  tail -n 20 "$build/build.log"
  exit 1
fi

# Run the cocotb tests from a random initial state of every register and memory
echo "coverage run $test, seed $seed"
export COCOTB_TEST_MODULES=test_$test
export COCOTB_TOPLEVEL=tb_$test
export COCOTB_RESULTS_FILE=$build/results.xml
export COCOTB_RANDOM_SEED=$seed
export COCOTB_TRUST_INERTIAL_WRITES=1
export TOPLEVEL_LANG=verilog
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH="$testdir:$root/dv:$root/dv/model:${PYTHONPATH:-}"
cd "$build"
set +e
"$build/obj/Vtop" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"$build/coverage.dat" >sim.log 2>&1
rc=$?
set -e
if [ $rc -ne 0 ]; then
  echo "Verilator model of $test exited $rc, see $build/sim.log"
  tail -n 20 sim.log
fi
if [ ! -s "$build/coverage.dat" ]; then
  echo "no coverage data from $test"
  rc=1
fi
python3 "$root/dv/check_results.py" "$build/results.xml" --sim-rc "$rc" \
  --known "$root/dv/known_failures.txt" >"$build/results.txt" || true
tail -n 1 "$build/results.txt" | sed "s/^/$test: /"
grep -E "^(FAIL|KNOWN)" "$build/results.txt" | sed "s/^/$test: /" || true
