#!/usr/bin/env bash
# Run the SymbiYosys proofs of the sequencer and the crossings
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-build/formal}
jobs=${JOBS:-2}
[[ $out == /* ]] || out=$root/$out

if ! command -v sby >/dev/null; then
  echo "FAIL formal: sby is not on PATH"
  exit 1
fi
mkdir -p "$out"
cd "$root/formal"

# Run every task of each proof file and fail on any task that did not pass
failed=()
for proof in mh_rseq mh_xing; do
  echo "formal: $proof.sby into $out/$proof"
  sby -j "$jobs" -f --prefix "$out/$proof" "$proof.sby" >"$out/$proof.log" 2>&1
  status=$?
  grep -F "] DONE (" "$out/$proof.log" | sed -E "s|.*\[$out/${proof}_(.*)\] DONE \(([A-Z]+).*|  \1 \2|"
  tasks=$(grep -c "\] DONE (" "$out/$proof.log")
  passes=$(grep -c "\] DONE (PASS" "$out/$proof.log")
  echo "formal: $proof.sby, $passes of $tasks tasks passed"
  if ((status != 0 || tasks == 0 || passes != tasks)); then
    failed+=("$proof")
  fi
done

if ((${#failed[@]} > 0)); then
  echo "FAIL formal: ${failed[*]}"
  exit 1
fi
echo "PASS formal"
