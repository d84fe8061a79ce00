#!/usr/bin/env bash
# Synthesis and static timing of a block or one of its units

set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
build=$(mkdir -p "${1:-$root/build/synth}" && cd "${1:-$root/build/synth}" && pwd)
jobs=${JOBS:-4}
block=${BLOCK:-d2d}
kind=${KIND:-0}
spare=${SPARE_LANES:-2}

fail() {
  echo "synth: FAIL: ${design:-$block}: $*" >&2
  exit 1
}

# Pick the block, the adapter or the lane repair controller
case $block in
  d2d) design=${DESIGN_NAME:-mh_d2d} ;;
  lane) design=${DESIGN_NAME:-mh_lane_repair} ;;
  *) fail "BLOCK must be d2d or lane, not '$block'" ;;
esac

# Check the tools
[[ -n "${FLOW_HOME:-}" && -f "$FLOW_HOME/Makefile" ]] || fail "FLOW_HOME does not point to the OpenROAD flow"
for tool in yosys openroad make; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done

# Abc hangs under a long TMPDIR
export TMPDIR=/tmp

# Copy the sources so that edits during the run cannot reach it. With RTL_REV
# set, rtl/ is taken from that commit instead of the working tree.
rm -rf "$build/snapshot" "$build/flow" "$build/sta.log"
mkdir -p "$build/snapshot"
if [[ -n "${RTL_REV:-}" ]]; then
  echo "synth: extracting rtl/ of $RTL_REV into $build/snapshot"
  git -C "$root" archive "$RTL_REV" rtl | tar -x -C "$build/snapshot" ||
    fail "cannot extract rtl/ of $RTL_REV"
  git -C "$root" rev-parse "$RTL_REV" > "$build/snapshot/revision.txt"
else
  echo "synth: copying rtl/ into $build/snapshot"
  cp -r "$root/rtl" "$build/snapshot/rtl"
  {
    git -C "$root" rev-parse HEAD 2> /dev/null || echo "no git revision"
    git -C "$root" status --porcelain -- rtl 2> /dev/null || true
  } > "$build/snapshot/revision.txt"
fi
echo "synth: snapshot of revision $(head -1 "$build/snapshot/revision.txt")," \
  "$(($(wc -l < "$build/snapshot/revision.txt") - 1)) rtl/ files differ from it"

flow=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk"
  BLOCK="$block"
  DESIGN_NAME="$design"
  KIND="$kind"
  SPARE_LANES="$spare"
  WORK_HOME="$build/flow"
  RTL_ROOT="$build/snapshot"
  NUM_CORES="$jobs")

# Run the stock synthesis step
echo "synth: $design: running Yosys through the OpenROAD flow, log in $build/flow/logs"
"${flow[@]}" synth > "$build/flow.log" 2>&1 || {
  tail -n 30 "$build/flow.log" >&2
  fail "flow synthesis stopped, see $build/flow.log"
}
results="$build/flow/results/asap7/$design/base"
reports="$build/flow/reports/asap7/$design/base"
[[ -s "$results/1_2_yosys.v" ]] || fail "no netlist in $results"
[[ -s "$reports/synth_stat.txt" ]] || fail "no cell statistics in $reports"

# Time the netlist at both corners
echo "synth: running OpenSTA at the WC and BC corners"
"${flow[@]}" run RUN_SCRIPT="$root/syn/sta.tcl" RUN_LOG_NAME_STEM=sta \
  > "$build/sta.log" 2>&1 || {
  tail -n 30 "$build/sta.log" >&2
  fail "timing analysis stopped, see $build/sta.log"
}
timing="$reports/sta_summary.txt"
[[ -s "$timing" ]] || fail "no timing summary in $reports"

# Print the area figures
cells=$(awk '/^ *[0-9]+ +[0-9.E+-]+ +cells$/ {print $1; exit}' "$reports/synth_stat.txt")
[[ "$cells" =~ ^[0-9]+$ ]] || fail "cell count not found in synth_stat.txt"
flops=$(awk '/^ *[0-9]+ +[0-9.E+-]+ +DFF/ {sum += $1} END {print sum + 0}' "$reports/synth_stat.txt")
((flops > 0)) || [[ $design == mh_crc32 ]] || fail "no flip-flop count in synth_stat.txt"
macros=$(grep -c '^ *fakeram7_64x256 ' "$results/1_2_yosys.v" || true)
if [[ "$design" =~ ^(mh_d2d|mh_retry|mh_ram_sp)$ && "$macros" -eq 0 ]]; then
  fail "the replay buffer did not map to fakeram7_64x256 macros"
fi
echo
echo "Cells: $cells, of which $flops flip-flops"
echo "Memory macros: $macros fakeram7_64x256"
grep -E '^ *fakeram7_64x256 ' "$results/1_2_yosys.v" | awk '{sub(/^\\/, "", $2); print "  " $2}' || true

# Print the timing summary, which must hold every section
for section in "Worst slack per corner" "Worst setup slack per clock pair" \
  "Worst hold slack per clock pair" "Clock uncertainty and crossing bound" \
  "Link-fabric crossing endpoints with negative hold slack" "Worst setup paths"; do
  grep -q "^$section" "$timing" || fail "section '$section' missing from $timing"
done
echo
cat "$timing"
grep -q '^end of report' "$timing" || fail "timing summary incomplete"
! grep -q MISMATCH "$timing" || fail "clock uncertainty or crossing bound differs from the constraints"

# Require a slack figure per corner and check, and no negative setup slack
for corner in WC BC; do
  for check in setup hold; do
    grep -qE "^$corner +$check +-?[0-9]" "$timing" || fail "no $check slack at $corner in $timing"
  done
done
awk '$2 == "setup" && ($1 == "WC" || $1 == "BC") && $3 + 0 < 0 {bad = 1} END {exit bad}' \
  "$timing" || fail "negative setup slack in $timing"
echo
echo "synth: done, netlist and reports in $build/flow"
