#!/usr/bin/env bash
# Run one cocotb testbench on Verilator with line, branch and cover-point counters
# usage: coverage_test.sh build MODEL_DIR TEST
#        coverage_test.sh run MODEL_DIR RUN_DIR TEST [SEED]
# A run with SWR_SHARD=K/N set runs share K of N of the suite's tests.
set -euo pipefail
mode=$1; shift
root=$(cd "$(dirname "$0")/.." && pwd)
libdir=$(python3 -m cocotb_tools.config --lib-dir)
share=$(python3 -m cocotb_tools.config --share)

build_model() {
  local model=$1 test=$2
  local testdir=$root/dv/tests/$test
  mkdir -p "$model"
  model=$(cd "$model" && pwd)
  rm -f "$model/obj/Vtop"

  # Add the core cover points wherever the test elaborates the core
  local extra=() sources
  sources=$(python3 "$root/scripts/flist.py" "$testdir/files.f")
  if grep -q '/rtl/top/swr_core\.sv$' <<<"$sources"; then
    extra+=("$root/rtl/checkers/swr_core_cov.sv")
  fi

  echo "coverage build $test"
  if ! verilator -cc --exe -Mdir "$model/obj" --top-module "tb_$test" \
      --vpi --public-flat-rw --prefix Vtop -o Vtop \
      -LDFLAGS "-Wl,-rpath,$libdir -L$libdir -lcocotbvpi_verilator" \
      --timescale 1ns/1ps --timing --assert --coverage-line --coverage-user \
      -Wno-fatal -Wno-lint -Wno-style \
      "$share/lib/verilator/verilator.cpp" -F "$testdir/files.f" "${extra[@]}" \
      >"$model/build.log" 2>&1; then
    echo "Verilator failed on $test, see $model/build.log"
    tail -n 20 "$model/build.log"
    exit 1
  fi

  # Compile in the calling make's job slots where there is one, else in COV_BUILD_JOBS
  local jobs=(-j "${COV_BUILD_JOBS:-2}")
  if [[ "${MAKEFLAGS:-}" == *jobserver* ]]; then
    jobs=()
  fi
  if ! make -s "${jobs[@]}" -C "$model/obj" -f Vtop.mk \
      OPT_FAST=-O1 OPT_SLOW=-O0 >>"$model/build.log" 2>&1; then
    echo "C++ build failed on $test, see $model/build.log"
    tail -n 20 "$model/build.log"
    exit 1
  fi
  echo "coverage build $test took $SECONDS s"
}

run_model() {
  local model=$1 build=$2 test=$3 seed=${4:-1}
  local testdir=$root/dv/tests/$test
  model=$(cd "$model" && pwd)
  mkdir -p "$build"
  build=$(cd "$build" && pwd)
  rm -f "$build/results.xml" "$build/coverage.dat" "$build/collected.txt"
  if [ ! -x "$model/obj/Vtop" ]; then
    echo "no Verilator model of $test in $model"
    exit 1
  fi

  # Run the cocotb tests from a random initial state of every register and memory
  echo "coverage run $test${SWR_SHARD:+, shard $SWR_SHARD}, seed $seed"
  export COCOTB_TEST_MODULES=shard,test_$test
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
  "$model/obj/Vtop" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$build/coverage.dat" >sim.log 2>&1
  local rc=$?
  set -e
  if [ $rc -ne 0 ]; then
    echo "Verilator model of $test exited $rc, see $build/sim.log"
    tail -n 20 sim.log
  fi
  if [ ! -s "$build/coverage.dat" ]; then
    echo "no coverage data from $test"
    rc=1
  fi
  local status=0
  python3 "$root/dv/check_results.py" "$build/results.xml" --sim-rc "$rc" \
    --known "$root/dv/known_failures.txt" >"$build/results.txt" || status=1
  tail -n 1 "$build/results.txt" | sed "s/^/$test: /;s/\$/ in $SECONDS s/"
  grep -E "^(FAIL|KNOWN)" "$build/results.txt" | sed "s/^/$test: /" || true
  return $status
}

case $mode in
  build) build_model "$@" ;;
  run) run_model "$@" ;;
  *) echo "usage: coverage_test.sh build MODEL_DIR TEST | run MODEL_DIR RUN_DIR TEST [SEED]"; exit 2 ;;
esac
