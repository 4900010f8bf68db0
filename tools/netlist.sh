#!/usr/bin/env bash
# usage: netlist.sh ROOT OUT TESTDIR NETLIST START [SECONDS]
# Runs the testbench TESTDIR/tb_<name>.sv against a synthesized netlist in Poppy, with the
# kit's cell models (NETLIST_CELLS) and the RAM macro models of rtl/prim/models, and writes
# PASS or FAIL with its reason to OUT/result. START is x, for every flop, latch and macro
# output unknown at time 0 in four states, or a seed, for a random two-state start of the
# netlist. The run fails after SECONDS of wall-clock time (default 7200).
set -uo pipefail

root=$1
out=$2
test_dir=$3
netlist=$4
start=$5
limit=${6:-7200}
name=$(basename "$test_dir")

rm -rf "$out"
mkdir -p "$out"
out=$(cd "$out" && pwd)
netlist=$(realpath -m "$netlist")

verdict() {
  echo "$1 $2" > "$out/result"
  echo "netlist: $name $1 $2"
  [ "$1" = PASS ]
  exit $?
}

[ -f "$netlist" ] || verdict FAIL "missing netlist $netlist"
[ -f "$root/$test_dir/tb_$name.sv" ] || verdict FAIL "missing $test_dir/tb_$name.sv"
[ -f "$root/$test_dir/files.f" ] || verdict FAIL "missing $test_dir/files.f"
[ -n "${NETLIST_CELLS:-}" ] || verdict FAIL "NETLIST_CELLS is empty"
for cells in $NETLIST_CELLS; do
  [ -f "$cells" ] || verdict FAIL "missing cell models $cells"
done

# the testbench's csh_gnss is a stand-in with the build parameter, so the netlist's top is renamed
renamed=$(grep -c '^module csh_gnss(' "$netlist")
[ "$renamed" = 1 ] || verdict FAIL "netlist has $renamed csh_gnss modules"
sed 's/^module csh_gnss(/module csh_gnss_netlist(/' "$netlist" > "$out/netlist.v"

seed=1
init=""
if [ "$start" != x ]; then
  seed=$start
  init="--two-state=random:$seed --two-state-module csh_gnss_netlist"
fi

# test generators, as for the RTL tests
for gen in "$root/$test_dir"/gen*.py; do
  [ -e "$gen" ] || continue
  (cd "$out" && ${PYTHON:-python3} "$gen" "$root" "$seed") > "$out/$(basename "$gen" .py).log" 2>&1 \
    || verdict FAIL "generator $(basename "$gen") failed"
done

{
  grep -v '^\s*\(//.*\)\?$' "$root/$test_dir/files.f" | sed "s|^|$root/|"
  echo "$out/netlist.v"
  for cells in $NETLIST_CELLS; do
    echo "-v $cells"
  done
  for model in "$root"/rtl/prim/models/*.sv; do
    echo "-v $model"
  done
  echo "$root/$test_dir/tb_$name.sv"
} > "$out/files.f"

cmd="poppy sim --timescale 1ns/1ps -nospecify -I $root/rtl -f $out/files.f --top tb_$name --seed $seed $init"
echo "$cmd" > "$out/command"
begin=$(date +%s)
(cd "$out" && timeout --kill-after=30 "$limit" $cmd) > "$out/sim.log" 2>&1
code=$?
seconds=$(( $(date +%s) - begin ))
echo "$seconds" > "$out/seconds"

[ "$code" = 124 ] || [ "$code" = 137 ] && verdict FAIL "over the wall-clock limit of $limit s"
if grep -q -E '^\S+:[0-9]+: error:' "$out/sim.log"; then
  verdict FAIL "build error: $(grep -m1 -E '^\S+:[0-9]+: error:' "$out/sim.log")"
fi
[ "$code" = 0 ] || verdict FAIL "exit $code: $(grep -m1 -E '^(ERROR|FATAL)' "$out/sim.log")"
if grep -q -E '^(ERROR|FATAL)\b|^%?[Ee]rror\b' "$out/sim.log"; then
  verdict FAIL "$(grep -m1 -E '^(ERROR|FATAL)\b|^%?[Ee]rror\b' "$out/sim.log")"
fi
grep -q 'TEST PASSED' "$out/sim.log" || verdict FAIL "no TEST PASSED in the log"
verdict PASS "in $seconds s"
