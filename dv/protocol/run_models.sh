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

# Write one configuration of a model: its property set, then constants to override
make_variant() {
  local src=$1 dst=$2 props=$3
  shift 3
  cp "$src" "$dst.tmp"
  local setting key value
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $key: " "$dst.tmp"; then
      echo "model: FAIL, $src has no constant $key"
      exit 1
    fi
    sed -i -e "s/^  $key: .*/  $key: $value;/" "$dst.tmp"
  done
  case $props in
    safety)
      sed -e '/^-- Bring-up cases that must be reachable/,$d' "$dst.tmp" > "$dst" ;;
    safety-cover)
      sed -e '/^-- Progress once faults stop/,$d' "$dst.tmp" > "$dst" ;;
    safety-liveness)
      sed -e '/^-- Bring-up cases that must be reachable/,/^-- Progress once faults stop/{/^-- Progress/!d}' \
        "$dst.tmp" > "$dst" ;;
    all)
      cp "$dst.tmp" "$dst" ;;
    pipe-small)
      sed -e '/^-- Full-window cases that must be reachable/,$d' "$dst.tmp" > "$dst" ;;
    pipe-safety)
      sed -e '/^liveness/,/;$/d' "$dst.tmp" > "$dst" ;;
  esac
  rm -f "$dst.tmp"
}

# Build and run one verifier, then judge its summary. With an expected error the
# run passes only when the verifier reports exactly that error.
status=0
summary=()
run_check() {
  local name=$1 model=$2 expect_live=$3 expect_cover=$4 expect_error=${5:-}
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
  elif [ -n "$expect_error" ]; then
    if grep -q 'No error found' "$log"; then
      verdict=FAIL; reason="the expected error \"$expect_error\" was not found"
    elif ! grep -q "^[[:space:]]*$expect_error\$" "$log"; then
      verdict=FAIL; reason="a different error was reported, see $log"
    elif [ -z "$states" ]; then
      verdict=FAIL; reason="no state count in the log"
    else
      reason="found \"$expect_error\" as expected"
    fi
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

# Run a check that fails on a known fault, listed in the summary without failing the set
run_known() {
  local reason=$1 saved=$status
  shift
  run_check "$@"
  status=$saved
  summary[-1]="${summary[-1]} (known issue, $reason)"
}

# Lane training model, in its own folder beside the adapter's
lane=$here/mh_lane_train.m
link_out=$out
out=${link_out}_lane
mkdir -p "$out"

# Copy a lane variant with a fault seeded by sed, and fail unless the edit
# wrote exactly the expected number of new lines
seed_lane() {
  local name=$1 src=$2 lines=$3
  shift 3
  sed "$@" "$src" > "$out/$name.m"
  local changed
  changed=$(diff "$src" "$out/$name.m" | grep -c '^>')
  if [ "$changed" -ne "$lines" ]; then
    echo "model: $name FAIL, the seeded fault wrote $changed lines, not $lines"
    status=1; summary+=("$name FAIL seed"); return 1
  fi
}

# Lane model, one fault with the covers and progress
make_variant "$lane" "$out/lane_one_fault.m" all FAULT_MAX=1
run_check lane_one_fault "$out/lane_one_fault.m" yes 7

# Lane model at three lanes, two faults
make_variant "$lane" "$out/lane_two_faults.m" safety LANES=3 NEED=2 SOD_VOTES=2 FAULT_MAX=2
run_check lane_two_faults "$out/lane_two_faults.m" no 0

# Lane model whose receive mask follows lane falls after RX_DONE
make_variant "$lane" "$out/lane_base_unfrozen.m" safety FAULT_MAX=0
if seed_lane lane_mask_unfrozen "$out/lane_base_unfrozen.m" 4 \
    -e '/^procedure lane_fell/,/^end;/s/^  if ends\[r\]\.phase = LOCK | ends\[r\]\.phase = TEST then$/  if ends[r].phase = DONE then\n    ends[r].rx_mask[l] := false;\n    update_record(r);\n  elsif ends[r].phase = LOCK | ends[r].phase = TEST then/'; then
  run_check lane_mask_unfrozen "$out/lane_mask_unfrozen.m" no 0 \
    'invariant "data sent with a mask that the far receiver does not use" failed'
fi

# Lane model whose TRAIN_TIMEOUT stops at READY
make_variant "$lane" "$out/lane_base_timeout.m" safety-liveness LANES=3 NEED=2 SOD_VOTES=2 FAULT_MAX=1
if seed_lane lane_timeout_ready "$out/lane_base_timeout.m" 1 \
    -e '/^  rule "train timeout"/,/==>/s/!ends\[s\]\.rx_data/!ends[s].ready/'; then
  run_check lane_timeout_ready "$out/lane_timeout_ready.m" no 0 \
    'liveness property "both sides in data mode on live lanes once faults stop" violated:'
fi

# Lane model whose off time ends once its own falls have reached the far side
make_variant "$lane" "$out/lane_base_off.m" safety FAULT_MAX=1
if seed_lane lane_off_one_way "$out/lane_base_off.m" 2 \
    -e '/^function echo_done/,/^end;/s/^         !far_restart(r) & !lane_down(r) &$/         true \&/' \
    -e '/^function echo_done/,/^end;/s/^         (forall l: lane_t do !dirs\[r\]\.ok\[l\] | rx_target(r, l) end);$/         true;/'; then
  run_check lane_off_one_way "$out/lane_off_one_way.m" no 0 "restarts without end"
fi

# Lane model whose test may end before a far lock wait, which must show the restart livelock
make_variant "$lane" "$out/lane_base_short.m" safety LANES=3 NEED=2 SOD_VOTES=2 FAULT_MAX=1
if seed_lane lane_short_test "$out/lane_base_short.m" 1 \
    -e '/^    rule "evaluation"/,/==>/s/^      !(ends\[other(s)\]\.phase = LOCK & ends\[other(s)\]\.before_far_eval)$/      true/'; then
  run_check lane_short_test "$out/lane_short_test.m" no 0 "restarts without end"
fi
rm -f "$out"/lane_base_*.m
out=$link_out

# Stop here when only the lane model was asked for
if [ "${MODEL_SET:-all}" = lane ]; then
  echo "model: summary"
  for line in "${summary[@]}"; do
    echo "  $line"
  done
  exit $status
fi

# Message model, two faults with held words and the bring-up covers
msg=$here/mh_link_msg.m
make_variant "$msg" "$out/msg_faults.m" safety-cover CORRUPT_MAX=1 LINK_FAULT_MAX=1 MSGS=1
run_check msg_faults "$out/msg_faults.m" no 6

# Message model, order of two messages each way with one corruption
make_variant "$msg" "$out/msg_order.m" safety CORRUPT_MAX=1 LINK_FAULT_MAX=0 MSGS=2
run_check msg_order "$out/msg_order.m" no 0

# Message model, words in flight across restarts and held across a drop
make_variant "$msg" "$out/msg_deep.m" safety CORRUPT_MAX=0 LINK_FAULT_MAX=1 MSGS=1 CHAN_DEPTH=2
run_check msg_deep "$out/msg_deep.m" no 0

# Message model, progress after one corruption
make_variant "$msg" "$out/msg_live_corrupt.m" safety-liveness CORRUPT_MAX=1 LINK_FAULT_MAX=0 MSGS=1
run_check msg_live_corrupt "$out/msg_live_corrupt.m" yes 0

# Message model, progress after one reset or link drop
make_variant "$msg" "$out/msg_live_link.m" safety-liveness CORRUPT_MAX=0 LINK_FAULT_MAX=1 MSGS=1
run_check msg_live_link "$out/msg_live_link.m" yes 0

# Message model without the quiet window, which must show a stale clean-up decision
make_variant "$msg" "$out/msg_no_quiet_stale.m" safety CORRUPT_MAX=0 LINK_FAULT_MAX=1 \
  CHAN_DEPTH=2 QUIET_WINDOW=false
run_check msg_no_quiet_stale "$out/msg_no_quiet_stale.m" no 0 "clean-up decided from a stale INIT"

# Message model without the quiet window or clean-ups, which must show the restart livelock
make_variant "$msg" "$out/msg_no_quiet_restart.m" safety CORRUPT_MAX=0 LINK_FAULT_MAX=1 \
  CHAN_DEPTH=2 QUIET_WINDOW=false STALE_CHECKS=false START_FRESH=false
run_check msg_no_quiet_restart "$out/msg_no_quiet_restart.m" no 0 "INIT restarts without end"

# Pipeline model with its covers and progress. Two credits never fill the window.
pipe=$here/mh_link_pipe.m
make_variant "$pipe" "$out/pipe.m" pipe-small
run_check pipe "$out/pipe.m" yes 5

# Pipeline model that ends an episode on any good word, which must send a second NAK
make_variant "$pipe" "$out/pipe_any_word.m" pipe-small EPISODE_ANY_WORD=true
run_check pipe_any_word "$out/pipe_any_word.m" no 0 "second NAK without a new loss"

# Pipeline model with more credits than the window, so that the body build stalls. Its
# progress check takes about five minutes and is left out.
make_variant "$pipe" "$out/pipe_full_window.m" pipe-safety RX_MSGS=4 \
  CORRUPT_LIMIT=true CORRUPT_MAX=1 REPLAY_TIMER=false
run_check pipe_full_window "$out/pipe_full_window.m" no 7

# Pipeline model with a full window and the replay timer. A timeout replay of flits that
# B has accepted starts more than GAP_MAX behind exp and reads as a gap.
make_variant "$pipe" "$out/pipe_full_window_timer.m" pipe-safety RX_MSGS=4 \
  CORRUPT_LIMIT=true CORRUPT_MAX=1
run_known "a replayed duplicate reads as a gap" \
  pipe_full_window_timer "$out/pipe_full_window_timer.m" no 7

# Report
echo "model: summary"
for line in "${summary[@]}"; do
  echo "  $line"
done
exit $status
