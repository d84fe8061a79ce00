#!/usr/bin/env bash
# Coverage run over the test list

set -u
cd "$(dirname "$0")/../.."
root=$(pwd)

list=${1:-dv/tests/list}
known=${2:-dv/tests/known_issues}
jobs=${COV_JOBS:-4}
build=build/cov
start=$(date +%s)

fail() {
  echo "coverage: FAIL $*"
  exit 1
}

# Check the tools and inputs
for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done
for file in "$list" "$known" rtl/mh_d2d.f dv/coverage/exclusions.txt doc/test_plan.rst; do
  [[ -f $file ]] || fail "missing $file"
done

# Start from an empty build folder
rm -rf "$build"
mkdir -p "$build/bin" "$build/data" "$build/logs" "$build/results" "$build/unit" "$build/top"

# Wrap verilator for the unit scripts. The wrapper adds the coverage options and the
# cover points, and refuses a build outside build/cov so that a unit script that
# ignores the build-folder override cannot overwrite another build. The added files
# are given relative to the repository root, where every unit script builds, so that
# their coverage points merge with those of the top-level build.
real_verilator=$(command -v verilator)
cat >"$build/bin/verilator" <<EOF
#!/usr/bin/env bash
mdir=
previous=
for arg in "\$@"; do
  if [[ \$previous == -Mdir || \$previous == --Mdir ]]; then mdir=\$arg; fi
  previous=\$arg
done
case \$mdir in
  $root/$build/*|$build/*) ;;
  *) echo "coverage: refusing a build in '\$mdir', outside $build"; exit 1 ;;
esac
exec "$real_verilator" "\$@" --coverage-line --coverage-user \\
  dv/coverage/mh_cov_points.sv dv/coverage/mh_cov_dump.cpp
EOF
chmod +x "$build/bin/verilator"

# Build the two-die testbench with coverage
build_top() {
  echo "coverage: building the top-level testbench"
  verilator --cc --exe --build --assert -j 2 \
    -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    --coverage-line --coverage-user \
    --top-module mh_d2d -f rtl/mh_d2d.f dv/coverage/mh_cov_points.sv \
    -CFLAGS "-O2 -std=c++17 -I$root/dv/model -I$root/sw" -LDFLAGS -lz \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" \
    -Mdir "$build/top/obj" -o mh_tb_top \
    dv/tb/*.cpp dv/model/*.cpp dv/coverage/mh_cov_dump.cpp \
    >"$build/top/build.log" 2>&1
}
build_top &
top_build_pid=$!

# Run one test with its own coverage folder and record the result
run_test() {
  local name=$1
  shift
  local command="$*"
  local data=$root/$build/data/$name
  local log=$build/logs/$name.log
  local seconds result
  mkdir -p "$data"
  seconds=$(date +%s)
  if [[ $command =~ ^dv/tb/run_top\.sh\ +([A-Za-z0-9_]+)(\ +([0-9]+))?\ *$ ]]; then
    local case_name=${BASH_REMATCH[1]}
    local case_file=dv/tests/cases/$case_name.case
    local seed=${BASH_REMATCH[3]:-}
    if [[ ! -f $case_file ]]; then
      echo "no case file $case_file" >"$log"
      result=FAIL
    else
      # Take the seed from the case unless the list gives one, as the top-level script does
      [[ -n $seed ]] || seed=$(sed -n 's/^seed *= *\([0-9]*\).*/\1/p' "$case_file")
      seed=${seed:-1}
      if MH_COV_DIR=$data timeout 1200 "$build/top/obj/mh_tb_top" "$case_file" "+seed=$seed" \
        "+verilator+seed+$seed" "+verilator+rand+reset+2" >"$log" 2>&1; then
        result=PASS
      else
        result=FAIL
      fi
    fi
  else
    if PATH=$root/$build/bin:$PATH BUILD_DIR=$build/unit/$name BUILD=$build/unit/$name \
      MH_COV_DIR=$data timeout 1200 bash -c "$command" >"$log" 2>&1; then
      result=PASS
    else
      result=FAIL
    fi
  fi
  seconds=$(($(date +%s) - seconds))
  if [[ $result == PASS ]] && ! compgen -G "$data/*.dat" >/dev/null; then
    result=NODATA
  fi
  echo "$result $seconds" >"$build/results/$name"
  echo "coverage: $result $name (${seconds}s)"
}
export -f run_test
export root build

# Read the test list
unit_tests=()
top_tests=()
while read -r name command; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  if [[ $command == dv/tb/run_top.sh* ]]; then
    top_tests+=("$name $command")
  else
    unit_tests+=("$name $command")
  fi
done <"$list"
((${#unit_tests[@]} + ${#top_tests[@]} > 0)) || fail "no tests in $list"
echo "coverage: ${#unit_tests[@]} unit and ${#top_tests[@]} top-level tests from $list"

# Run the unit tests one at a time beside the top build, two cores each
printf '%s\n' "${unit_tests[@]}" | xargs -P 1 -I{} bash -c 'run_test {}'

if ! wait "$top_build_pid"; then
  tail -n 40 "$build/top/build.log"
  fail "top-level testbench build"
fi

# Run the top-level cases in parallel
printf '%s\n' "${top_tests[@]}" | xargs -P "$jobs" -I{} bash -c 'run_test {}'

# Sort the results
passed=()
failed=()
known_failed=()
for entry in "${unit_tests[@]}" "${top_tests[@]}"; do
  name=${entry%% *}
  read -r result _ <"$build/results/$name" 2>/dev/null || result=MISSING
  if [[ $result == PASS ]]; then
    passed+=("$name")
  elif [[ $result == FAIL ]] && grep -qx "$name" "$known"; then
    known_failed+=("$name")
  else
    failed+=("$name:$result")
  fi
done
echo "coverage: ${#passed[@]} passed, ${#failed[@]} failed, ${#known_failed[@]} listed known issues failed"
((${#known_failed[@]} == 0)) || echo "coverage: known issues left out of the merge: ${known_failed[*]}"

# Merge the data of the passing tests only
data_files=()
for name in "${passed[@]}"; do
  data_files+=("$build/data/$name"/*.dat)
done
((${#data_files[@]} > 0)) || fail "no coverage data"
echo "coverage: merging ${#data_files[@]} data files"
verilator_coverage --write "$build/merged.dat" "${data_files[@]}" >"$build/logs/merge.log" 2>&1 ||
  fail "verilator_coverage merge, see $build/logs/merge.log"
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" >>"$build/logs/merge.log" 2>&1 ||
  fail "verilator_coverage info, see $build/logs/merge.log"
verilator_coverage --annotate "$build/annotated" "$build/merged.dat" >>"$build/logs/merge.log" 2>&1 ||
  fail "verilator_coverage annotate, see $build/logs/merge.log"

# Keep the data of failing known-issue tests apart, to name the cover points they reach
known_data=()
for name in "${known_failed[@]}"; do
  compgen -G "$build/data/$name/*.dat" >/dev/null && known_data+=("$build/data/$name")
done

# Report per module and check the goals
status=0
python3 dv/coverage/report.py --info "$build/merged.info" --dat "$build/merged.dat" \
  --files rtl/mh_d2d.f --exclusions dv/coverage/exclusions.txt \
  --bind dv/coverage/mh_cov_points.sv --uncovered "$build/uncovered.txt" \
  --by-test "$build/cover_tests.txt" --plan doc/test_plan.rst \
  --test-data "${passed[@]/#/$build/data/}" --known-data "${known_data[@]}" || status=1

if ((${#failed[@]} > 0)); then
  echo "coverage: FAIL tests that did not pass: ${failed[*]}"
  status=1
fi
echo "coverage: finished in $(($(date +%s) - start))s"
if ((status == 0)); then
  echo "coverage: PASS"
else
  echo "coverage: FAIL"
fi
exit $status
