#!/usr/bin/env bash
# Build and run the mh_regs and mh_probe unit testbenches on fixed seeds
set -euo pipefail
cd "$(dirname "$0")/../../.."

build=${BUILD_DIR:-build/unit/regs}
seeds=(1 2 3 4)
mkdir -p "$build" "$build/probe"

# The APB half period is a variable, which -Wno-ZERODLY accepts
echo "regs: building testbench in $build"
verilator --binary --timing --assert -j 2 --timescale 1ps/1ps -Wno-ZERODLY \
  --x-assign unique --x-initial unique \
  --top-module tb_mh_regs -Mdir "$build" -o Vtb_mh_regs \
  rtl/mh_pkg.sv rtl/mh_regs_pkg.sv rtl/mh_sync.sv rtl/mh_regs_reset.sv \
  rtl/mh_regs_apb.sv rtl/mh_regs_file.sv rtl/mh_regs.sv dv/unit/regs/tb_mh_regs.sv \
  >"$build/build.log" 2>&1 || { tail -n 30 "$build/build.log"; exit 1; }

echo "probe: building testbench in $build/probe"
verilator --binary --timing --assert -j 2 --timescale 1ps/1ps -Wno-ZERODLY \
  --x-assign unique --x-initial unique \
  --top-module tb_mh_probe -Mdir "$build/probe" -o Vtb_mh_probe \
  rtl/mh_pkg.sv rtl/mh_probe.sv dv/unit/regs/tb_mh_probe.sv \
  >"$build/probe/build.log" 2>&1 || { tail -n 30 "$build/probe/build.log"; exit 1; }

# Run every seed from random initial state
failed=0
for seed in "${seeds[@]}"; do
  echo "regs: seed $seed"
  if "$build/Vtb_mh_regs" "+seed=$seed" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    >"$build/seed_$seed.log" 2>&1 && grep -q "^PASS" "$build/seed_$seed.log"; then
    grep -E "^phase|^  " "$build/seed_$seed.log" | sed 's/^/  /'
    echo "regs: seed $seed passed"
  else
    tail -n 20 "$build/seed_$seed.log"
    echo "regs: seed $seed failed"
    failed=1
  fi

  echo "probe: seed $seed"
  if "$build/probe/Vtb_mh_probe" "+seed=$seed" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    >"$build/probe/seed_$seed.log" 2>&1 && grep -q "^PASS" "$build/probe/seed_$seed.log"; then
    grep -E "^phase|^  " "$build/probe/seed_$seed.log" | sed 's/^/  /'
    echo "probe: seed $seed passed"
  else
    tail -n 20 "$build/probe/seed_$seed.log"
    echo "probe: seed $seed failed"
    failed=1
  fi

  echo "probe: unarmed, seed $seed"
  if "$build/probe/Vtb_mh_probe" "+seed=$seed" +unarmed +verilator+rand+reset+2 "+verilator+seed+$seed" \
    >"$build/probe/unarmed_seed_$seed.log" 2>&1 && grep -q "^PASS" "$build/probe/unarmed_seed_$seed.log"; then
    grep -E "^phase|^  " "$build/probe/unarmed_seed_$seed.log" | sed 's/^/  /'
    echo "probe: unarmed, seed $seed passed"
  else
    tail -n 20 "$build/probe/unarmed_seed_$seed.log"
    echo "probe: unarmed, seed $seed failed"
    failed=1
  fi
done
exit $failed
