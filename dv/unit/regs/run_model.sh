#!/usr/bin/env bash
# Register crossing model checks
set -uo pipefail
cd "$(dirname "$0")/../../.."

build=${BUILD_DIR:-build/unit/regs_model}
threads=${THREADS:-2}
limit=300
model=dv/unit/regs/mh_regs_handshake.m
mkdir -p "$build"

# Check the tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "regs model: $tool not found"
    exit 1
  fi
done

# Write and compile one size of the model
build_checker() {
  local name=$1 steps=$2 link=$3 apb=$4 accesses=$5 rounds=$6
  sed -e "s/^  FLUSH_STEPS: .*;/  FLUSH_STEPS: $steps;/" \
    -e "s/^  LINK_RESETS: .*;/  LINK_RESETS: $link;/" \
    -e "s/^  APB_RESETS: .*;/  APB_RESETS: $apb;/" \
    -e "s/^  ACCESS_BUDGET: .*;/  ACCESS_BUDGET: $accesses;/" \
    -e "s/^  PROGRESS_ROUNDS: .*;/  PROGRESS_ROUNDS: $rounds;/" \
    "$model" >"$build/$name.m"
  if ! grep -q "^  PROGRESS_ROUNDS: $rounds;" "$build/$name.m"; then
    echo "regs model: $name could not be configured"
    return 1
  fi
  rumur --threads "$threads" --deadlock-detection off "$build/$name.m" \
    --output "$build/$name.c" >"$build/$name.rumur.log" 2>&1 &&
    cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
}

# Run a checker in the time left, keeping a reserve for the checkers after it.
# expect is "pass" or a pattern for the assertions that may fail.
failed=0
check() {
  local name=$1 reserve=$2 expect=$3 status=0 start summary
  local left=$((limit - SECONDS - reserve))
  if ((left <= 0)); then
    echo "regs model: $name FAIL, no time left"
    failed=1
    return
  fi
  echo "regs model: $name, exploring with $threads threads (at most ${left}s)"
  start=$SECONDS
  timeout "$left" "$build/$name" >"$build/$name.log" 2>&1 || status=$?
  summary=$(grep -E "^[[:space:]]*[0-9]+ states, [0-9]+ rules fired" "$build/$name.log" | tail -n 1 |
    sed -e 's/^[[:space:]]*//')
  if [[ -z $summary ]]; then
    echo "regs model: $name FAIL, no summary (exit $status after $((SECONDS - start))s)"
    failed=1
  elif [[ $expect == pass ]]; then
    if ((status == 0)) && grep -q "No error found" "$build/$name.log"; then
      echo "regs model: $name passed, $summary"
    else
      grep -A 1 "error trace for the error" "$build/$name.log" | tail -n 1
      echo "regs model: $name FAIL, $summary"
      failed=1
    fi
  elif grep -q -E "$expect" "$build/$name.log"; then
    grep -o -E "$expect" "$build/$name.log" | head -n 1 | sed -e 's/^/  /'
    echo "regs model: $name found the expected failure, $summary"
  else
    echo "regs model: $name FAIL, expected \"$expect\" (exit $status), $summary"
    failed=1
  fi
}

# Safety with one reset of each side and two accesses. Progress within 56
# rounds with one reset of one side and one access, each side in turn.
echo "regs model: generating and compiling the checkers"
build_checker safety 6 1 1 2 0 || exit 1
build_checker progress_link 6 1 0 1 56 || exit 1
build_checker progress_apb 6 0 1 1 56 || exit 1
build_checker four_steps 4 1 1 2 0 || exit 1
build_checker short_bound 6 0 0 1 51 || exit 1

check safety 100 pass
check progress_link 55 pass
check progress_apb 20 pass

# Seeded faults: four flush steps must let a stale toggle through, and 51 rounds
# must be too few from power-on alone, whose own bound is 52. Which of the two
# stale-toggle assertions fails first depends on the thread schedule.
check four_steps 5 "access executed after it completed|access completed without being executed exactly once"
check short_bound 0 "within the round bound"

echo "regs model: $SECONDS s in all"
exit $failed
