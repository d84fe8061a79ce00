#!/usr/bin/env bash
# Model-check the register crossing handshake with rumur
set -euo pipefail
cd "$(dirname "$0")/../../.."

build=${BUILD_DIR:-build/unit/regs_model}
threads=${THREADS:-2}
mkdir -p "$build"

echo "regs model: generating and compiling the checker"
rumur --threads "$threads" dv/unit/regs/mh_regs_handshake.m --output "$build/handshake.c"
cc -O2 -mcx16 -o "$build/handshake" "$build/handshake.c" -lpthread

# A checker that stops early or prints no summary counts as a failure
echo "regs model: exploring with $threads threads"
status=0
timeout 600 "$build/handshake" >"$build/handshake.log" 2>&1 || status=$?
grep -A 2 -E "error trace for the error|^Status" "$build/handshake.log" | grep -v "^--" || true
tail -n 2 "$build/handshake.log"
if ((status != 0)) || ! grep -q "No error found" "$build/handshake.log"; then
  echo "regs model: failed"
  exit 1
fi
echo "regs model: passed"
