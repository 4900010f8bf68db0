#!/usr/bin/env bash
# usage: eqcheck.sh ROOT OUTDIR TOP NETLIST [NAME=VALUE...]
# Proves the routed NETLIST of one layout run equal to the RTL of TOP with the same
# parameters. OUTDIR/eq/status holds the exit code and the wall time; only exit 0 passes.
set -uo pipefail

root=$1
out=$(realpath "$2")
top=$3
netlist=$4
shift 4

eq=$out/eq
rm -rf "$eq"
mkdir -p "$eq/in"
status=$eq/status

fail() {
  echo "eqcheck: $top: $*" >&2
  printf 'exit 5\nseconds 0\nnote %s\n' "$*" > "$status"
  exit 1
}

[ -f "$netlist" ] || fail "missing netlist $netlist"
[ -d "$out/syn/stages" ] || fail "missing synthesis stages $out/syn/stages"

# the checker takes no links and no inputs in its own folder, so inputs sit one folder below
cp "$netlist" "$eq/in/net.v"
cp -r "$out/syn/stages" "$eq/in/stages"
libs=()
for lib in ${EQ_LIBS:?} ${SYN_MACRO_LIBS:?}; do
  [ -f "$lib" ] || fail "missing library $lib"
  case $lib in
    *.gz) gunzip -c "$lib" > "$eq/in/$(basename "${lib%.gz}")" ;;
    *) cp "$lib" "$eq/in/" ;;
  esac
  libs+=("in/$(basename "${lib%.gz}")")
done

# the reference: the RTL as word-level cells, the macros as boxes from their Liberty files
files=()
while read -r line; do
  line=${line%%//*}
  line=$(echo "$line" | xargs)
  [ -n "$line" ] && files+=("$root/$line")
done < "$root/rtl/csh_gnss_large.f"
params=()
for param in "$@"; do
  params+=(-G "$param")
done
macro_libs=()
for lib in $SYN_MACRO_LIBS; do
  macro_libs+=(--lib "$lib")
done
${SYNTH:-gatesyn} ref --top "$top" "${macro_libs[@]}" -I "$root/rtl" "${params[@]}" \
  --findings "$eq/in/findings.txt" -o "$eq/in/ref.v" "${files[@]}" > "$eq/ref.log" 2>&1 \
  || fail "the reference was not written, see $eq/ref.log"

# an x of the reference may take any value where the findings name one
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$eq/in/findings.txt"; then
  golden_x=dont_care
fi

# every clock port of the top; with more than one, the pulse rule is off and crossings go unchecked
clocks=$(grep -Eo '^\s*input\s+(wire\s+)?(\[[^]]*\]\s*)?(clk_i|band_clk_i)\b' "$eq/in/ref.v" \
  | grep -Eo '(clk_i|band_clk_i)$' | sort -u | sed "s/.*/'&'/" | paste -sd, -)
[ -n "$clocks" ] || fail "no clock port found in the reference"
lib_list=$(printf "'%s'," "${libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${lib_list%,}]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: [$clocks]"
  case $clocks in
    *,*) echo "control_rule: off" ;;
  esac
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQ_WALL_S:-1800}"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} > "$eq/job.yaml"

start=$(date +%s.%N)
(cd "$eq" && ${EQCHECK:-eqcheck} --config job.yaml > run.log 2>&1)
code=$?
end=$(date +%s.%N)
seconds=$(awk -v start="$start" -v end="$end" 'BEGIN { printf "%.1f", end - start }')
printf 'exit %d\nseconds %s\ngolden_x %s\n' "$code" "$seconds" "$golden_x" > "$status"
echo "eqcheck: $top exit $code in $seconds s"
exit $code
