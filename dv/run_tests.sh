#!/usr/bin/env bash
# Test list runner
#
# Runs every test of the list file given as the first argument. A line holds
# a test name and the command that runs it. Tests named in the known-issues
# file still run and are reported, but their failures do not fail the run.

set -u

list=$1
known=${2:-dv/tests/known_issues}
logs=build/logs
mkdir -p "$logs"

passed=0
failed=0
known_failed=0
failures=()

# Run each test with a wall-clock guard
while read -r name command; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  start=$(date +%s)
  echo "RUN  $name"
  if timeout 1200 bash -c "$command" >"$logs/$name.log" 2>&1; then
    result=PASS
  else
    result=FAIL
  fi
  seconds=$(($(date +%s) - start))

  # Classify known issues
  if [[ $result == FAIL ]] && grep -qx "$name" "$known" 2>/dev/null; then
    echo "KNOWN $name (${seconds}s, listed known issue)"
    known_failed=$((known_failed + 1))
    continue
  fi

  echo "$result $name (${seconds}s)"
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name")
    tail -n 20 "$logs/$name.log" | sed 's/^/    /'
  fi
done <"$list"

# Report the summary
if ((known_failed > 0)); then
  echo "$known_failed listed known issues failed as expected"
fi
if ((failed > 0)); then
  echo "failed: ${failures[*]}"
fi
echo "$passed passed, $failed failed"
((failed == 0))
