#!/usr/bin/env bash
# usage: elab.sh ROOT OUTDIR TOP FILELIST [NAME=VALUE...]
# Reads the design as synthesis would and refuses latches, combinational loops,
# undriven and multiply driven nets. The clock gate is the only intended latch and
# stays a black box; the RAM macros are black boxes declared from their models' ports.
set -euo pipefail

root=$1
out=$2
top=$3
list=$4
shift 4

mkdir -p "$out"
python3 "$root/scripts/macro_stubs.py" "$out/macro_stubs.sv" "$root"/rtl/prim/models/*.sv

params=()
for p in "$@"; do
  params+=(-G "$p")
done

# file lists name their files from the repository root
cd "$root"
${SYNTH:-gatesyn} lint --top "$top" --rules chip --no-latches \
  --blackbox csh_clock_gate \
  --ours "$out/macro_stubs.sv" --empty-blackboxes \
  -I rtl "${params[@]}" -f "$list" \
  --lists "$out/lint_" > "$out/elab.log" 2>&1
