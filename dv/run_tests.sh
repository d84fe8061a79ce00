#!/usr/bin/env bash
# Test list runner
#
# Runs every test of the list file given as the first argument. A line holds
# a test name and the command that runs it. Tests named in the known-issues
# file still run and are reported, but their failures do not fail the run.

set -u

list=${1:-}
known=${2:-dv/tests/known_issues}
logs=build/logs

# Refuse a missing list or known-issues file, which would otherwise run nothing
for file in "$list" "$known"; do
  if [[ ! -r $file || -d $file ]]; then
    echo "tests: no file '$file'"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
mkdir -p "$logs"

passed=0
failed=0
known_failed=0
failures=()
declare -A seen=()

# Run each test with a wall-clock guard. The test reads no input, so that it cannot
# take the lines of the list that follow it.
while read -r name command; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  start=$(date +%s)
  echo "RUN  $name"
  ran=0
  timed_out=0
  if [[ -n ${seen[$name]:-} ]]; then
    echo "duplicate test name $name in $list" >"$logs/$name.dup.log"
    result=FAIL
    log=$logs/$name.dup.log
  elif [[ -z $command ]]; then
    echo "no command for $name in $list" >"$logs/$name.log"
    result=FAIL
    log=$logs/$name.log
    seen[$name]=1
  else
    log=$logs/$name.log
    timeout 1200 bash -c "$command" </dev/null >"$log" 2>&1
    status=$?
    ran=1
    if ((status == 0)); then
      result=PASS
    else
      result=FAIL
      if ((status == 124)); then
        echo "tests: wall-clock time-out after 1200 s" >>"$log"
        timed_out=1
      fi
    fi
    seen[$name]=1
  fi
  seconds=$(($(date +%s) - start))

  # Classify known issues, except a time-out, a duplicate or a line without a command
  if [[ $result == FAIL ]] && ((ran == 1 && timed_out == 0)) && grep -qxF "$name" "$known"; then
    echo "KNOWN $name (${seconds}s, listed known issue)"
    known_failed=$((known_failed + 1))
    continue
  fi
  if [[ $result == PASS ]] && grep -qxF "$name" "$known"; then
    echo "note: $name passed although it is listed as a known issue"
  fi

  echo "$result $name (${seconds}s)"
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name")
    tail -n 20 "$log" | sed 's/^/    /'
  fi
done <"$list"

# Count an empty list as a failure, since it checked nothing
if ((passed + failed + known_failed == 0)); then
  echo "tests: no test in $list"
  failed=1
  failures+=("(empty list)")
fi

# Report the summary
if ((known_failed > 0)); then
  echo "$known_failed listed known issues failed as expected"
fi
if ((failed > 0)); then
  echo "failed: ${failures[*]}"
fi
echo "$passed passed, $failed failed"
((failed == 0))
