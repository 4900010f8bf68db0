#!/usr/bin/env bash
# usage: pnr.sh ROOT BUILD RUNS_FILE RUN
# One layout run of the list: synthesis of its top with its parameters, the OpenROAD flow
# scripts from the netlist to GDS on laypnr, and the equivalence check of the routed
# netlist. BUILD/RUN/status holds the exit code and the wall time of each step.
set -uo pipefail

root=$1
out=$(realpath -m "$2/$4")
run=$4
row=$(awk -v run="$run" '{ sub(/#.*/, "") } $1 == run' "$root/$3")
[ -n "$row" ] || { echo "pnr: no run $run in $3" >&2; exit 1; }
set -- $row
top=$2
utilization=$3
shift 3

rm -rf "$out"
mkdir -p "$out/syn"
status=$out/status
: > "$status"

fail() {
  echo "pnr: $run: $*" >&2
  echo "failed $*" >> "$status"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$FLOW_HOME/Makefile" ] || fail "no flow Makefile in $FLOW_HOME"
for lib in ${SYN_SLOW_LIBS:?} ${SYN_MACRO_LIBS:?}; do
  [ -f "$lib" ] || fail "missing library $lib"
done
export SYN_THREADS=${SYN_THREADS:-3}

step() {
  local name=$1
  shift
  local start end code
  start=$(date +%s.%N)
  "$@"
  code=$?
  end=$(date +%s.%N)
  awk -v name="$name" -v code="$code" -v start="$start" -v end="$end" \
    'BEGIN { printf "%s exit %d seconds %.1f\n", name, code, end - start }' >> "$status"
  return $code
}

# synthesis, keeping the stages for the equivalence check
step synth ${SYNTH:-gatesyn} "$root/tools/layout_synth.tcl" "$root" "$out/syn" "$top" \
  "$root/syn/csh_gnss.sdc" "$root/rtl/csh_gnss_large.f" "$@" > "$out/syn/synth.log" 2>&1 \
  || fail "synthesis, see $out/syn/synth.log"

# the flow redoes every stage on each call, so one call runs it to the end
step flow make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/layout/config.mk" \
  WORK_HOME="$out/flow" \
  DESIGN_NAME="$top" \
  DESIGN_NICKNAME="$run" \
  SYNTH_NETLIST_FILES="$out/syn/synth.v" \
  CORE_UTILIZATION="$utilization" \
  NUM_CORES="${NUM_CORES:-3}" \
  OPENROAD_EXE="${LAYPNR:-$(command -v laypnr)}" \
  finish > "$out/flow.log" 2>&1 \
  || fail "flow, see $out/flow.log"

netlist=$out/flow/results/asap7/$run/base/6_final.v
"$root/tools/eqcheck.sh" "$root" "$out" "$top" "$netlist" "$@" || fail "equivalence, see $out/eq"
echo "pnr: $run done, reports in $out/flow"
