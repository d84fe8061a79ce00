#!/usr/bin/env bash
# Run the SymbiYosys proofs of the sequencer and the crossings
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-build/formal}
jobs=${JOBS:-2}
known=$root/formal/known_issues
[[ $out == /* ]] || out=$root/$out

if ! command -v sby >/dev/null; then
  echo "FAIL formal: sby is not on PATH"
  exit 1
fi
mkdir -p "$out"
cd "$root/formal"

# Run every task of each proof file. A task fails the run unless it passed,
# or it failed with a counterexample and is listed as a known issue.
failed=()
known_failed=0
for proof in mh_rseq mh_xing; do
  echo "formal: $proof.sby into $out/$proof"
  start=$(date +%s)
  sby -j "$jobs" -f --prefix "$out/$proof" "$proof.sby" >"$out/$proof.log" 2>&1
  seconds=$(($(date +%s) - start))
  tasks=0
  passes=0
  while read -r task status; do
    tasks=$((tasks + 1))
    if [[ $status == PASS ]]; then
      passes=$((passes + 1))
      echo "  $task PASS"
    elif [[ $status == FAIL ]] && grep -qx "$proof/$task" "$known"; then
      known_failed=$((known_failed + 1))
      echo "  $task KNOWN (listed known issue)"
    else
      echo "  $task $status"
      failed+=("$proof/$task")
    fi
  done < <(grep -F "] DONE (" "$out/$proof.log" | sed -E "s|.*\[$out/${proof}_(.*)\] DONE \(([A-Z]+).*|\1 \2|")
  echo "formal: $proof.sby, $passes of $tasks tasks passed in ${seconds}s"
  expected=$(sed -n '/^\[tasks\]/,/^$/p' "$proof.sby" | grep -c '^[a-z0-9_]* ')
  if ((tasks == 0 || tasks != expected)); then
    echo "formal: $proof.sby reported $tasks of $expected tasks"
    failed+=("$proof")
  fi
done

if ((known_failed > 0)); then
  echo "formal: $known_failed listed known issues failed as expected"
fi
if ((${#failed[@]} > 0)); then
  echo "FAIL formal: ${failed[*]}"
  exit 1
fi
echo "PASS formal"
