#!/usr/bin/env bash
# Build the two-die testbench and run one top-level case

set -eu
cd "$(dirname "$0")/../.."
root=$(pwd)

name=${1:?usage: dv/tb/run_top.sh <case name> [seed]}
case_file=dv/tests/cases/$name.case
if [[ ! -f $case_file ]]; then
  echo "FAIL $name: no case file $case_file"
  exit 1
fi

# Take the seed from the case unless one is given
seed=${2:-$(sed -n 's/^seed *= *\([0-9]*\).*/\1/p' "$case_file")}
seed=${seed:-1}

# Build the binary, one build at a time
obj=build/verif/obj
mkdir -p "$obj"
echo "build: verilator into $obj"
flock build/verif/.lock verilator --cc --exe --build --assert -j 2 \
  -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  --top-module mh_d2d -f rtl/mh_d2d.f \
  -CFLAGS "-O2 -std=c++17 -I$root/dv/model -I$root/sw" -LDFLAGS -lz \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" \
  -Mdir "$obj" -o mh_tb_top \
  dv/tb/tb_main.cpp dv/tb/tb_bench.cpp dv/tb/tb_corners.cpp dv/tb/tb_regs.cpp dv/tb/tb_probe.cpp \
  dv/tb/tb_lowlat.cpp dv/tb/tb_replay_limit.cpp dv/model/mh_tlm.cpp \
  >build/verif/build.log 2>&1 || {
  tail -n 40 build/verif/build.log
  echo "FAIL $name: testbench build failed"
  exit 1
}

# Run from random initial state with a fixed seed
echo "run: $name seed $seed"
exec "$obj/mh_tb_top" "$case_file" "+seed=$seed" "+verilator+seed+$seed" "+verilator+rand+reset+2"
