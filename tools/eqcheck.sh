#!/usr/bin/env bash
# Prove netlists of one top equal to its RTL with eqcheck
# usage: eqcheck.sh TOP WORK_DIR "LIBS" HINTS_DIR NETLIST... -- SOURCES...
# Each netlist is proved in its own job; the run fails unless every job exits 0.
set -euo pipefail
top=$1; work=$2; libs=$3; hints=$4
shift 4
netlists=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do netlists+=("$1"); shift; done
[ "${1:-}" = "--" ] || { echo "eqcheck $top: no source list"; exit 1; }
shift
[ ${#netlists[@]} -gt 0 ] || { echo "eqcheck $top: no netlist"; exit 1; }

# The checker refuses inputs in its working folder and paths through links
rm -rf "$work"; mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cd "$work"

# Write the reference, macros as boxes
lib_args=(); lib_list=""
for lib in $libs; do
  lib_args+=(--lib "$lib")
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
# Keep the modules that synthesis kept as black boxes (EQCHECK_BOXES) as boxes of the reference too
box_args=()
for box in ${EQCHECK_BOXES:-}; do
  box_args+=(--blackbox "$box")
done
# Name each box by its parameter values, as synthesis does for these runs
[ ${#box_args[@]} -eq 0 ] || { box_args+=(--boxes-by-parameters); echo "eqcheck $top: black boxes ${EQCHECK_BOXES}"; }

echo "eqcheck $top: reference"
gatesyn ref --top "$top" "${lib_args[@]}" "${box_args[@]}" -o in/ref.v --findings in/findings.txt "$@" >in/ref.log 2>&1 \
  || { echo "eqcheck $top: reference failed, see $work/in/ref.log"; exit 1; }
# Name what the reference leaves open; golden_x: free still holds the netlist to every value of an x
if grep -Eq "^stop " in/findings.txt; then
  echo "eqcheck $top: no reference written:"; grep -E "^stop " in/findings.txt; exit 1
fi
grep -Ev "^(wire|memory|module|file|box) " in/findings.txt | sed "s/^/eqcheck $top: finding: /" || true

hint_line=""
if [ -n "$hints" ]; then
  cp -r "$hints" in/hints
  hint_line="hints: ['in/hints']"
fi

# Name the reset (EQCHECK_RESET as NAME=VALUE), held for EQCHECK_RESET_CYCLES ticks
reset_lines=""
if [ -n "${EQCHECK_RESET:-}" ]; then
  reset_lines="reset: {${EQCHECK_RESET%%=*}: ${EQCHECK_RESET#*=}}
reset_cycles: ${EQCHECK_RESET_CYCLES:-1}"
  echo "eqcheck $top: reset ${EQCHECK_RESET} for ${EQCHECK_RESET_CYCLES:-1} cycles"
fi

# What registers with no reset may power up as (EQCHECK_UNSET_REGISTERS), which the pass line names
if [ -n "${EQCHECK_UNSET_REGISTERS:-}" ]; then
  reset_lines="$reset_lines
unset_registers: ${EQCHECK_UNSET_REGISTERS}"
  echo "eqcheck $top: unset registers ${EQCHECK_UNSET_REGISTERS}"
fi

# Let an x of the reference take any value that serves (EQCHECK_GOLDEN_X=dont_care), which the pass line names
golden_x=${EQCHECK_GOLDEN_X:-free}
[ "$golden_x" = free ] || echo "eqcheck $top: golden_x $golden_x"

# Cap the checker's search threads per job (EQCHECK_THREADS); empty leaves its default
thread_line=""
if [ -n "${EQCHECK_THREADS:-}" ]; then
  thread_line="threads: ${EQCHECK_THREADS}"
  echo "eqcheck $top: ${EQCHECK_THREADS} threads per job"
fi

# prove(name): one job, its exit status written to name.rc
prove() {
  local name=$1 start rc verdict
  echo "eqcheck $top: proving $name"
  start=$(date +%s)
  set +e
  eqcheck --config "$name.yaml" >"$name.log" 2>&1
  rc=$?
  set -e
  verdict=$(grep -o "Verdict: .*" "$name.log" | tail -n 1 | cut -c1-160)
  echo "eqcheck $top: $name exit $rc in $(( $(date +%s) - start )) s: ${verdict:-no verdict}"
  echo $rc >"$name.rc"
}

# Write each job, then prove the netlists one after another, or all at once with EQCHECK_PARALLEL=1
status=0
names=()
for netlist in "${netlists[@]}"; do
  name=$(basename "$netlist" .v)
  [ -f "$netlist" ] || { echo "eqcheck $top: missing netlist $netlist"; status=1; continue; }
  cp "$netlist" "in/$name.v"
  cat >"$name.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/$name.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock_gates: as_enables
clock: ['clk']
$reset_lines
budget_wall_s: ${EQCHECK_WALL_S:-1800}
$hint_line
$thread_line
JOB
  names+=("$name")
done

for name in "${names[@]}"; do
  if [ "${EQCHECK_PARALLEL:-0}" = 1 ]; then
    prove "$name" &
  else
    prove "$name"
  fi
done
wait
for name in "${names[@]}"; do
  [ "$(cat "$name.rc" 2>/dev/null)" = 0 ] || status=1
done
exit $status
