#!/usr/bin/env bash
# usage: synth.sh ROOT OUTDIR TOP SDC FILELIST [NAME=VALUE...]
# Synthesizes one top at the slow corner and times it; tools/synth.tcl writes the
# reports, and OUTDIR/status holds the exit code and the wall time of the run.
set -uo pipefail

root=$1
out=$2
top=$3
sdc=$4
list=$5
shift 5

rm -rf "$out"
mkdir -p "$out"

fail() {
  echo "synth: $top: $*" | tee "$out/synth.log" >&2
  printf 'exit 1\nseconds 0\n' > "$out/status"
  exit 1
}

# every library must be there, or the run would time against a partial kit
[ -n "${SYN_SLOW_LIBS:-}" ] || fail "SYN_SLOW_LIBS is empty"
[ -n "${SYN_MACRO_LIBS:-}" ] || fail "SYN_MACRO_LIBS is empty"
for lib in $SYN_SLOW_LIBS $SYN_MACRO_LIBS; do
  [ -f "$lib" ] || fail "missing library $lib"
done
[ -f "$root/$sdc" ] || fail "missing constraints $root/$sdc"
[ -f "$root/$list" ] || fail "missing file list $root/$list"
export SYN_THREADS=${SYN_THREADS:-$(nproc)}

start=$(date +%s.%N)
${SYNTH:-gatesyn} "$root/tools/synth.tcl" "$root" "$out" "$top" "$root/$sdc" "$root/$list" "$@" \
  > "$out/synth.log" 2>&1
code=$?
end=$(date +%s.%N)
seconds=$(awk -v start="$start" -v end="$end" 'BEGIN { printf "%.1f", end - start }')
printf 'exit %d\nseconds %s\n' "$code" "$seconds" > "$out/status"
echo "synth: $top exit $code in $seconds s, reports in $out"
exit $code
