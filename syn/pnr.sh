#!/usr/bin/env bash
# Layout of mh_d2d and mh_lane_repair unit by unit

set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
build=$(mkdir -p "${1:-$root/build/pnr}" && cd "${1:-$root/build/pnr}" && pwd)
shift || true
cores=${JOBS:-$(nproc)}
cell_limit=40000
block=${BLOCK:-all}
spare=${SPARE_LANES:-2}

fail() {
  echo "pnr: FAIL: $*" >&2
  exit 1
}

# Runs of each block. mh_pack and mh_unpack are past the cell limit at full
# size, so each runs with smaller queues or buffers, and their largest
# sub-units also run alone. mh_lane_rx places the aligner of the mh_lane_align
# run as a macro, so it starts once that run has passed.
d2d_runs=(mh_unpack_b32 mh_pack_q16 mh_unpack_rxbuf_64 mh_retry mh_chan_msg mh_chan_str mh_regs
  mh_xing mh_pack_txq mh_pack_arb mh_probe mh_rseq mh_lctl mh_rstc)
lane_runs=(mh_lane_align mh_lane_rx mh_lane_vote mh_lane_tx mh_lane_deskew mh_lane_regs
  mh_lane_eval mh_lane_train)

# Peak memory of each run in GiB, rounded up from the flow logs of its last
# layout (mh_lane_tx and mh_lane_vote estimated from their cell counts), and
# the memory that the runs at one time may take together. Detailed routing
# sets the peak, and a run not listed counts as 4 GiB.
declare -A run_memory=([mh_lane_rx]=15 [mh_unpack_b32]=11 [mh_pack_q16]=10
  [mh_unpack_rxbuf_64]=10 [mh_retry]=8 [mh_pack_txq]=7 [mh_chan_msg]=5 [mh_chan_str]=5
  [mh_lane_vote]=5 [mh_lane_tx]=5)
memory_total=$(awk '/^MemTotal:/ {print int($2 / 1048576)}' /proc/meminfo)
memory_budget=${MEMORY_GB:-$((memory_total - 3))}
[[ $memory_budget =~ ^[0-9]+$ ]] || fail "MEMORY_GB must be a whole number of GiB, not '$memory_budget'"
runs=("$@")
if [[ ${#runs[@]} -eq 0 ]]; then
  case $block in
    all) runs=("${d2d_runs[0]}" "${lane_runs[@]:0:2}" "${d2d_runs[@]:1}" "${lane_runs[@]:2}") ;;
    d2d) runs=("${d2d_runs[@]}") ;;
    lane) runs=("${lane_runs[@]}") ;;
    *) fail "BLOCK must be all, d2d or lane, not '$block'" ;;
  esac
fi

# Two runs at a time on eight cores or more, each with half of them, unless
# PARALLEL says otherwise
parallel=${PARALLEL:-$((cores >= 8 ? 2 : 1))}
run_cores=$((cores / parallel))
((run_cores >= 1)) || fail "JOBS=$cores cores cannot carry $parallel runs at a time"

# Check the tools
[[ -n "${FLOW_HOME:-}" && -f "$FLOW_HOME/Makefile" ]] || fail "FLOW_HOME does not point to the OpenROAD flow"
for tool in yosys openroad make; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done
export TMPDIR=/tmp

# Copy the sources and the flow settings so that edits during the runs cannot
# reach them. With RTL_REV set, rtl/ is taken from that commit instead of the
# working tree.
rm -rf "$build/snapshot"
mkdir -p "$build/snapshot"
cp -r "$root/syn" "$build/snapshot/syn"
if [[ -n "${RTL_REV:-}" ]]; then
  git -C "$root" archive "$RTL_REV" rtl | tar -x -C "$build/snapshot" ||
    fail "cannot extract rtl/ of $RTL_REV"
  revision=$(git -C "$root" rev-parse --short "$RTL_REV")
  changed=$(git -C "$root" status --porcelain -- syn 2> /dev/null | wc -l)
  echo "pnr: rtl/ of revision $revision, $changed syn/ files differ from HEAD"
else
  cp -r "$root/rtl" "$build/snapshot/rtl"
  revision=$(git -C "$root" rev-parse --short HEAD 2> /dev/null || echo "no git revision")
  changed=$(git -C "$root" status --porcelain -- rtl syn 2> /dev/null | wc -l)
  echo "pnr: snapshot of revision $revision, $changed rtl/ and syn/ files differ from it"
fi
echo "pnr: ${#runs[@]} runs, up to $parallel at a time on $run_cores cores each and within $memory_budget GiB"
if [[ " ${runs[*]} " == *" mh_lane_rx "* && " ${runs[*]} " != *" mh_lane_align "* ]]; then
  echo "pnr: mh_lane_rx places the aligner views that an earlier mh_lane_align run left in $build"
fi

# Lay out one run, check it and write its summary row
lay_out() {
  local run=$1 design=$1 unit_block=d2d kind=0 beats= cells= result=FAIL
  case $run in
    mh_chan_msg) design=mh_chan kind=0 ;;
    mh_chan_str) design=mh_chan kind=1 ;;
    mh_unpack_rxbuf_64) design=mh_unpack_rxbuf beats=64 ;;
    mh_unpack_b32) design=mh_unpack beats=32 ;;
    mh_pack_q16) design=mh_pack beats=16 ;;
    mh_lane_*) unit_block=lane ;;
  esac
  local work=$build/$run
  local log=$build/$run.log
  local align=$build/mh_lane_align/results/asap7/mh_lane_align/base
  local flow=(make -C "$FLOW_HOME" --no-print-directory
    DESIGN_CONFIG="$build/snapshot/syn/config.mk"
    BLOCK="$unit_block"
    DESIGN_NAME="$design"
    KIND="$kind"
    SPARE_LANES="$spare"
    BEATS="$beats"
    ALIGN_MACRO="$align/mh_lane_align"
    ADDITIONAL_GDS="$([[ $design == mh_lane_rx ]] && echo "$align/6_final.gds")"
    WORK_HOME="$work"
    RTL_ROOT="$build/snapshot"
    NUM_CORES="$run_cores")
  local reports=$work/reports/asap7/$design/base
  rm -rf "$work" "$build/$run.row"
  local start
  start=$(date +%s)
  echo "pnr: $run: synthesis, log in $log"

  # Synthesize and hold the run to the cell limit
  if [[ $design == mh_lane_rx && ! -s $align/mh_lane_align.lef ]]; then
    echo "pnr: $run: no aligner macro, because the mh_lane_align run did not pass" | tee "$log"
  elif "${flow[@]}" synth > "$log" 2>&1; then
    cells=$(awk '/^ *[0-9]+ +[0-9.E+-]+ +cells$/ {print $1; exit}' "$reports/synth_stat.txt")
    if [[ ! "$cells" =~ ^[0-9]+$ ]]; then
      echo "pnr: $run: cell count not found in synth_stat.txt"
    elif ((cells > cell_limit)); then
      echo "pnr: $run: $cells cells, past the $cell_limit-cell limit for one run"
    else
      # Place, route and check
      echo "pnr: $run: $cells cells, placing and routing"
      if "${flow[@]}" >> "$log" 2>&1; then
        echo "pnr: $run: checking the routed design"
        "${flow[@]}" run RUN_SCRIPT="$build/snapshot/syn/pnr_check.tcl" RUN_LOG_NAME_STEM=pnr_check \
          >> "$log" 2>&1
        grep -q '^result PASS$' "$reports/pnr_check.txt" 2> /dev/null && result=PASS
      else
        echo "pnr: $run: the flow stopped, see $log"
      fi
    fi
  else
    echo "pnr: $run: synthesis stopped, see $log"
  fi

  # Write the aligner's abstract views for mh_lane_rx, each corner's timing
  # model from a session of that corner alone. With both corners loaded, the
  # flow wrote the BC model with the WC clock-to-output delays.
  if [[ $run == mh_lane_align && $result == PASS ]]; then
    echo "pnr: $run: writing the macro views"
    local corner
    for corner in WC BC; do
      if ! "${flow[@]}" CORNERS="$corner" generate_abstract >> "$log" 2>&1 ||
        [[ ! -s $align/mh_lane_align_$corner.lib ]]; then
        echo "pnr: $run: the $corner macro views were not written, see $log"
        result=FAIL
      fi
    done
    grep '^output_spread_' "$reports/pnr_check.txt" > "$align/mh_lane_align_spread.txt"
    [[ $result == PASS ]] || rm -f "$align/mh_lane_align.lef"
  fi
  local minutes=$((($(date +%s) - start + 59) / 60))

  # Log the figures, with a dash for each one the run did not reach
  value() {
    awk -v key="$1" '$1 == key {print $2; found = 1} END {if (!found) print "-"}' \
      "$reports/pnr_check.txt" 2> /dev/null || echo "-"
  }
  printf "%-18s %7s %9s %9s %9s %9s %5s %9s %7s %s\n" "$run" "${cells:--}" \
    "$(value setup_WC)" "$(value hold_WC)" "$(value setup_BC)" "$(value hold_BC)" \
    "$(value drc_violations)" "$(value unrouted_nets)" "$minutes" "$result" > "$build/$run.row"
  echo "pnr: $run: $result after $minutes minutes"
}

# Start the first run of the list whose slot and memory are free, passing over
# mh_lane_rx until the aligner is done and over a run that would take the runs
# past the memory budget, so a lighter run can overtake a heavier one. A run
# that needs more than the budget starts only alone.
running() {
  [[ -n $1 && " $(jobs -rp | tr '\n' ' ') " == *" $1 "* ]]
}
memory_of() {
  echo "${run_memory[$1]:-4}"
}
declare -A pids=()
pending=("${runs[@]}")
while ((${#pending[@]} > 0)); do
  while (($(jobs -rp | wc -l) >= parallel)); do
    wait -n
  done
  in_use=0
  for started in "${!pids[@]}"; do
    if running "${pids[$started]}"; then
      in_use=$((in_use + $(memory_of "$started")))
    fi
  done
  pick=-1
  for index in "${!pending[@]}"; do
    run=${pending[index]}
    if [[ $run == mh_lane_rx ]] && { running "${pids[mh_lane_align]:-}" ||
      [[ " ${pending[*]} " == *" mh_lane_align "* ]]; }; then
      continue
    fi
    if ((in_use > 0 && in_use + $(memory_of "$run") > memory_budget)); then
      continue
    fi
    pick=$index
    break
  done
  if ((pick < 0)); then
    wait -n
    continue
  fi
  run=${pending[pick]}
  lay_out "$run" &
  pids[$run]=$!
  pending=("${pending[@]:0:pick}" "${pending[@]:pick+1}")
done
wait

# Collect the rows in list order
summary=$build/summary.txt
printf "%-18s %7s %9s %9s %9s %9s %5s %9s %7s %s\n" run cells setup_WC hold_WC \
  setup_BC hold_BC drc unrouted minutes result > "$summary"
failed=0
for run in "${runs[@]}"; do
  if [[ -s $build/$run.row ]]; then
    cat "$build/$run.row" >> "$summary"
    grep -q ' PASS$' "$build/$run.row" || failed=$((failed + 1))
  else
    printf "%-18s %s\n" "$run" "no result, the run stopped" >> "$summary"
    failed=$((failed + 1))
  fi
done

echo
cat "$summary"
((failed == 0)) || fail "$failed of ${#runs[@]} runs missed, see $summary"
echo "pnr: all ${#runs[@]} runs pass"
