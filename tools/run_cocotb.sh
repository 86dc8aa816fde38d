#!/usr/bin/env bash
# Run one cocotb test bench on the simulator
# usage: run_cocotb.sh BUILD_DIR TOP TEST_MODULES FILELIST [SEED] [extra simulator words...]
set -euo pipefail
build=$1; top=$2; modules=$3; filelist=$4; seed=${5:-1}
shift 5 || shift $#
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
filelist=$(cd "$(dirname "$filelist")" && pwd)/$(basename "$filelist")
testdir=$(dirname "$filelist")
rm -f "$build/results.xml"
export COCOTB_TEST_MODULES="watchdog,shard,$modules"
if [ -z "${SWR_WATCHDOG_MS:-}" ] && [ -f "$testdir/watchdog_ms" ]; then
  export SWR_WATCHDOG_MS=$(cat "$testdir/watchdog_ms")
fi
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$build/results.xml
export COCOTB_RANDOM_SEED=$seed
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH="$testdir:$root/dv:$root/dv/model:${PYTHONPATH:-}"
cd "$build"
echo "simulate $top ($modules), seed $seed"
set +e
poppy sim --timescale 1ns/1ps -vpi "$(cocotb-config --lib-name-path vpi icarus)" \
  -F "$filelist" --top "$top" --seed "$seed" "$@" >sim.log 2>&1
rc=$?
set -e
grep -E "PASS|FAIL|Error|error:|Assertion|assert" sim.log | grep -v "^ *\*\* TEST" | tail -n 40 || true
if [ $rc -ne 0 ]; then
  echo "simulator exit $rc, see $build/sim.log"
  tail -n 20 sim.log
fi
python3 "$root/dv/check_results.py" "$build/results.xml" --sim-rc "$rc" --known "$root/dv/known_failures.txt"
