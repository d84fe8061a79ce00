#!/usr/bin/env bash
# Netlist checks of mh_lane_repair

set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

source_netlist=${1:-build/syn_lane/synth/flow/results/asap7/mh_lane_repair/base/1_2_yosys.v}
case_name=${GATE_CASE:-lane_clean_d8}
build=build/gate_lane
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

fail() {
  echo "gate lane: FAIL: $*"
  exit 1
}

# Check the tools and inputs
[[ -n "${FLOW_HOME:-}" && -d "$cells" ]] || fail "FLOW_HOME does not hold the asap7 cell models"
for tool in verilator iverilog vvp; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done
[[ -s "$source_netlist" ]] || fail "no netlist at $source_netlist (run make synth BLOCK=lane first)"
grep -q '^module mh_lane_repair' "$source_netlist" || fail "$source_netlist has no module mh_lane_repair"
case_file=dv/lane/tests/cases/$case_name.case
[[ -f $case_file ]] || fail "no case file $case_file"

# Copy the netlist so that a new synthesis run cannot change it under the checks
mkdir -p "$build"
rm -f "$build/netlist.v"
cp "$source_netlist" "$build/netlist.v" || fail "could not copy $source_netlist"
netlist=$build/netlist.v

# Take the lane count from the width of o_lane_tx_en
msb=$(sed -n 's/^ *output *\[\([0-9]*\):0\] *o_lane_tx_en;.*/\1/p' "$netlist" | head -1)
[[ "$msb" =~ ^[0-9]+$ ]] || fail "cannot find the width of o_lane_tx_en in the netlist"
spare=$((msb + 1 - 16))
case_spare=$(sed -n 's/^spare *= *\([0-9]*\).*/\1/p' "$case_file")
[[ ${case_spare:-2} -eq $spare ]] || fail "$case_name needs SPARE_LANES ${case_spare:-2}, the netlist has $spare"
cell_count=$(grep -c '_ASAP7_75t_[RLS]* ' "$netlist")
echo "gate lane: netlist $source_netlist, $cell_count cells, SPARE_LANES $spare"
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

# Check 1: reset from X in Icarus, with the link held off and with it enabled
echo "gate lane: compiling the reset bench in Icarus"
if measure "$build/reset_build.time" iverilog -g2012 -o "$build/reset.vvp" \
  -s mh_lane_gate_reset_tb -P "mh_lane_gate_reset_tb.SPARE_LANES=$spare" \
  dv/gate/mh_lane_gate_reset_tb.sv "$netlist" "${cell_models[@]}" \
  > "$build/reset_build.log" 2>&1; then
  echo "gate lane: reset bench compiled in $(cat "$build/reset_build.time")"
  for link_en in 0 1; do
    log=$build/reset_link_en$link_en.log
    echo "gate lane: reset from X with i_link_en $link_en"
    measure "$log.time" vvp -n "$build/reset.vvp" "+link_en=$link_en" > "$log" 2>&1
    status=$?
    grep '^gate reset:' "$log"
    if [[ $status -eq 0 ]] && grep -q "^gate reset: PASS" "$log"; then
      results+=("PASS reset from X with i_link_en $link_en ($(cat "$log.time"))")
    else
      results+=("FAIL reset from X with i_link_en $link_en, see $log ($(cat "$log.time"))")
    fi
  done
else
  tail -n 30 "$build/reset_build.log"
  results+=("FAIL reset bench did not compile, see $build/reset_build.log")
fi

# Check 2: one case of the lane testbench against the netlist. The bench reaches
# the block through its ports only, so its sources build unchanged on the
# netlist. Each generated file is compiled on its own at low optimization to
# keep the C++ compile within memory.
echo "gate lane: building the lane testbench on the netlist in Verilator"
obj=$build/tb_obj
mkdir -p "$obj"
if measure "$build/tb_build.time" verilator --cc --exe --build -j 2 \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
  --x-assign unique --x-initial unique \
  --top-module mh_lane_repair "$netlist" "${cell_models[@]}" \
  -CFLAGS "-std=c++17 -DLANE_SPARES=$spare -I$root/dv/lane/model -I$root/dv/lane/tb" \
  --output-groups 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -Mdir "$obj" -o lane_tb_gate \
  dv/lane/tb/lane_main.cpp dv/lane/tb/lane_bench.cpp dv/lane/tb/lane_phy.cpp \
  dv/lane/model/lane_model.cpp > "$build/tb_build.log" 2>&1; then
  echo "gate lane: testbench built in $(cat "$build/tb_build.time")"
  seed=$(sed -n 's/^seed *= *\([0-9]*\).*/\1/p' "$case_file")
  echo "gate lane: running $case_name on the netlist"
  measure "$build/tb_run.time" "$obj/lane_tb_gate" "$case_file" \
    "+seed=${seed:-1}" "+verilator+seed+${seed:-1}" "+verilator+rand+reset+2" \
    > "$build/tb_run.log" 2>&1
  status=$?
  tail -n 40 "$build/tb_run.log"
  if [[ $status -eq 0 ]] && grep -q "^PASS $case_name" "$build/tb_run.log"; then
    results+=("PASS lane testbench, $case_name ($(cat "$build/tb_run.time"))")
  else
    results+=("FAIL lane testbench, $case_name (exit $status), see $build/tb_run.log")
  fi
else
  tail -n 30 "$build/tb_build.log"
  results+=("FAIL lane testbench did not build, see $build/tb_build.log")
fi

# Summarize
echo
printf 'gate lane: %s\n' "${results[@]}"
for line in "${results[@]}"; do
  [[ $line == PASS* ]] || exit 1
done
echo "gate lane: all checks passed"
