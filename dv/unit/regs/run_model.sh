#!/usr/bin/env bash
# Model-check the register crossing handshake with rumur, within 300 s in all
set -euo pipefail
cd "$(dirname "$0")/../../.."

build=${BUILD_DIR:-build/unit/regs_model}
threads=${THREADS:-2}
limit=300
mkdir -p "$build"

# The access budget lets a run go quiet, which is not a deadlock. Liveness is checked.
compile() {
  rumur --threads "$threads" --deadlock-detection off "$1" --output "$2.c"
  cc -O2 -mcx16 -o "$2" "$2.c" -lpthread
}

# Run a checker in the time left, keeping the rest for the runs after it
explore() {
  local binary=$1 reserve=$2 status=0
  local left=$((limit - SECONDS - reserve))
  if ((left <= 0)); then
    echo "regs model: no time left for $binary"
    return 1
  fi
  timeout "$left" "$binary" >"$binary.log" 2>&1 || status=$?
  tail -n 2 "$binary.log"
  return $status
}

echo "regs model: generating and compiling the checkers"
sed -e 's/^  FLUSH_STEPS: .*;/  FLUSH_STEPS: 4;/' dv/unit/regs/mh_regs_handshake.m \
  >"$build/handshake_4.m"
compile dv/unit/regs/mh_regs_handshake.m "$build/handshake"
compile "$build/handshake_4.m" "$build/handshake_4"

# At the RTL's six flush steps the model must finish without an error. A checker
# that stops early or prints no summary counts as a failure.
echo "regs model: six flush steps, exploring with $threads threads"
failed=0
status=0
explore "$build/handshake" 40 || status=$?
grep -A 2 -E "error trace for the error|^Status" "$build/handshake.log" | grep -v "^--" || true
if ((status != 0)) || ! grep -q "No error found" "$build/handshake.log"; then
  echo "regs model: six flush steps failed"
  failed=1
else
  echo "regs model: six flush steps passed"
fi

# At four steps the model must still find the stale-echo failure
echo "regs model: four flush steps, expecting the known failure"
status=0
explore "$build/handshake_4" 0 || status=$?
if grep -q "access executed after it completed" "$build/handshake_4.log"; then
  echo "regs model: four flush steps found the known failure"
else
  echo "regs model: four flush steps did not find the known failure (exit $status)"
  failed=1
fi
echo "regs model: $SECONDS s"
exit $failed
