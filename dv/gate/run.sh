#!/usr/bin/env bash
# Netlist checks of mh_d2d

set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

source_netlist=${1:-build/synth/flow/results/asap7/mh_d2d/base/1_2_yosys.v}
case_name=${GATE_CASE:-gate_1to1}
build=build/gate
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

fail() {
  echo "gate: FAIL: $*"
  exit 1
}

# Check the tools and inputs
[[ -n "${FLOW_HOME:-}" && -d "$cells" ]] || fail "FLOW_HOME does not hold the asap7 cell models"
for tool in verilator iverilog vvp; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done
[[ -s "$source_netlist" ]] || fail "no netlist at $source_netlist (run make synth first)"
grep -qw '^module mh_d2d' "$source_netlist" || fail "$source_netlist has no module mh_d2d"

# Copy the netlist so that a new synthesis run cannot change it under the checks
mkdir -p "$build"
rm -f "$build/netlist.v"
cp "$source_netlist" "$build/netlist.v" || fail "could not copy $source_netlist"
netlist=$build/netlist.v
cell_count=$(grep -c '_ASAP7_75t_[RLS]* ' "$netlist")
echo "gate: netlist $source_netlist, $cell_count cells," \
  "$(grep -c '^ *fakeram7_64x256 ' "$netlist") fakeram7_64x256 macros"
[[ $cell_count -gt 0 ]] || fail "$source_netlist holds no ASAP7 cell"

# Find a model for every cell of the netlist
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
missing=$(grep -oE '^ *[A-Za-z0-9_]+_ASAP7_75t_(R|L|SL) ' "$netlist" | sort -u | while read -r cell; do
  grep -q "^module $cell\b" "${cell_models[@]}" || echo "$cell"
done)
[[ -z "$missing" ]] || fail "no cell model for: $missing"

measure() {
  /usr/bin/time -f "%e s, %M KB peak" -o "$1" "${@:2}"
}

results=()

# Check 1: the two-die testbench against the netlist. The model is compiled file by file without
# optimization, because with Verilator's default of one compile unit per job each unit grew past
# 3.5 GB within minutes on a netlist of this size.
echo "gate: building the two-die testbench on the netlist in Verilator"
obj=$build/tb_obj
mkdir -p "$obj"
if measure "$build/tb_build.time" verilator --cc --exe --build -j 2 \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
  --x-assign unique --x-initial unique \
  --top-module mh_d2d "$netlist" dv/gate/fakeram7_64x256_model.v "${cell_models[@]}" \
  -CFLAGS "-std=c++17 -DMH_GATE_NETLIST -I$root/dv/model -I$root/sw" -LDFLAGS -lz \
  --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -Mdir "$obj" -o mh_tb_gate \
  dv/tb/*.cpp dv/model/mh_tlm.cpp > "$build/tb_build.log" 2>&1; then
  echo "gate: testbench built in $(cat "$build/tb_build.time")"
  seed=$(sed -n 's/^seed *= *\([0-9]*\).*/\1/p' "dv/tests/cases/$case_name.case")
  echo "gate: running $case_name on the netlist"
  measure "$build/tb_run.time" "$obj/mh_tb_gate" "dv/tests/cases/$case_name.case" \
    "+seed=${seed:-1}" "+verilator+seed+${seed:-1}" "+verilator+rand+reset+2" \
    > "$build/tb_run.log" 2>&1
  status=$?
  cat "$build/tb_run.log"
  if [[ $status -eq 0 ]] && grep -q "^PASS $case_name" "$build/tb_run.log"; then
    results+=("PASS two-die testbench, $case_name ($(cat "$build/tb_run.time"))")
  else
    results+=("FAIL two-die testbench, $case_name (exit $status)")
  fi
else
  tail -n 30 "$build/tb_build.log"
  results+=("FAIL two-die testbench did not build, see $build/tb_build.log")
fi

# Check 2: reset from X in Icarus, at 1/1 and at 1/4
echo "gate: compiling the reset bench in Icarus"
if measure "$build/reset_build.time" iverilog -g2012 -o "$build/reset.vvp" -s mh_gate_reset_tb \
  dv/gate/mh_gate_reset_tb.sv dv/gate/fakeram7_64x256_model.v "$netlist" "${cell_models[@]}" \
  > "$build/reset_build.log" 2>&1; then
  echo "gate: reset bench compiled in $(cat "$build/reset_build.time")"
  for ratio in 1/1 1/4; do
    p=${ratio%/*}
    q=${ratio#*/}
    log=$build/reset_${p}_${q}.log
    echo "gate: reset from X at $ratio"
    measure "$log.time" vvp -n "$build/reset.vvp" "+p=$p" "+q=$q" > "$log" 2>&1
    status=$?
    grep '^gate reset:' "$log"
    if [[ $status -eq 0 ]] && grep -q "^gate reset: PASS" "$log"; then
      results+=("PASS reset from X at $ratio ($(cat "$log.time"))")
    else
      results+=("FAIL reset from X at $ratio, see $log ($(cat "$log.time"))")
    fi
  done
else
  tail -n 30 "$build/reset_build.log"
  results+=("FAIL reset bench did not compile, see $build/reset_build.log")
fi

# Summarize
echo
printf 'gate: %s\n' "${results[@]}"
for line in "${results[@]}"; do
  [[ $line == PASS* ]] || exit 1
done
echo "gate: all checks passed"
