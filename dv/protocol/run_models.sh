#!/usr/bin/env bash
# Link protocol model checks

set -u

# Resolve paths and settings
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
threads=${MODEL_THREADS:-2}
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Check the tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: FAIL, $tool not found"
    exit 1
  fi
done

# Write one configuration of a model with its budget and property set
make_variant() {
  local src=$1 dst=$2 corrupt=$3 link=$4 props=$5
  sed -e "s/^  CORRUPT_MAX: .*/  CORRUPT_MAX: $corrupt;/" \
      -e "s/^  LINK_FAULT_MAX: .*/  LINK_FAULT_MAX: $link;/" "$src" > "$dst.tmp"
  case $props in
    safety-cover)
      sed -e '/^-- Progress once faults stop/,$d' "$dst.tmp" > "$dst" ;;
    safety-liveness)
      sed -e '/^-- Bring-up cases that must be reachable/,/^-- Progress once faults stop/{/^-- Progress/!d}' \
        "$dst.tmp" > "$dst" ;;
    all)
      cp "$dst.tmp" "$dst" ;;
  esac
  rm -f "$dst.tmp"
}

# Build and run one verifier, then judge its summary
status=0
summary=()
run_check() {
  local name=$1 model=$2 expect_live=$3 expect_cover=$4
  local c="$out/$name.c" bin="$out/$name" log="$out/$name.log"
  echo "model: $name, generating and compiling"
  if ! rumur --quiet --colour off --deadlock-detection off --threads "$threads" \
      "$model" --output "$c"; then
    echo "model: $name FAIL, rumur rejected the model"
    status=1; summary+=("$name FAIL rumur"); return
  fi
  if ! cc -std=c11 -O2 -mcx16 -o "$bin" "$c" -lpthread; then
    echo "model: $name FAIL, the verifier does not compile"
    status=1; summary+=("$name FAIL compile"); return
  fi

  echo "model: $name, checking (limit ${limit}s)"
  local start end rc
  start=$(date +%s)
  timeout "$limit" "$bin" > "$log" 2>&1
  rc=$?
  end=$(date +%s)
  local states
  states=$(grep -Eo '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 | awk '{print $1}')

  local verdict=PASS reason=""
  if [ "$rc" -eq 124 ]; then
    verdict=FAIL; reason="timed out"
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    verdict=FAIL; reason="errors reported, see $log"
  elif [ -z "$states" ]; then
    verdict=FAIL; reason="no state count in the log"
  elif [ "$expect_live" = yes ] && ! grep -q '^liveness' "$model"; then
    verdict=FAIL; reason="liveness property missing"
  elif [ "$expect_cover" -gt 0 ] && \
       [ "$(grep -c 'cover ".*" hit [0-9]* times' "$log")" -ne "$expect_cover" ]; then
    verdict=FAIL; reason="expected $expect_cover covers hit"
  fi
  [ "$verdict" = PASS ] || status=1
  echo "model: $name $verdict, ${states:-?} states in $((end - start))s $reason"
  summary+=("$name $verdict ${states:-?} states $((end - start))s")
}

# Message model, two faults with the bring-up covers
make_variant "$here/mh_link_msg.m" "$out/msg_faults.m" 1 1 safety-cover
run_check msg_faults "$out/msg_faults.m" no 5

# Message model, progress after one corruption
make_variant "$here/mh_link_msg.m" "$out/msg_live_corrupt.m" 1 0 safety-liveness
run_check msg_live_corrupt "$out/msg_live_corrupt.m" yes 0

# Message model, progress after one reset or link drop
make_variant "$here/mh_link_msg.m" "$out/msg_live_link.m" 0 1 safety-liveness
run_check msg_live_link "$out/msg_live_link.m" yes 0

# Pipeline model with its covers and progress
cp "$here/mh_link_pipe.m" "$out/pipe.m"
run_check pipe "$out/pipe.m" yes 4

# Report
echo "model: summary"
for line in "${summary[@]}"; do
  echo "  $line"
done
exit $status
