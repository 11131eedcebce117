#!/usr/bin/env bash
# Runs the tests of dv/tests.list and the unit benches, and prints the summary.
# usage: run_tests.sh BUILD_DIR JOBS [TEST]
# With TEST, only its first line in dv/tests.list runs.
set -uo pipefail

build_dir=$1
jobs=$2
only=${3:-}
# TEST_SET=hn runs the home node's list on its own bench, and TEST_SET=sys the
# system test of both blocks, neither with coverage data.
test_set=${TEST_SET:-amu}
if [ "$test_set" = hn ]; then
  test_list=dv/hn_tests.list
  log_dir=$build_dir/hn_tests
  cov_dir=$build_dir/hn_coverage/data
elif [ "$test_set" = sys ]; then
  test_list=dv/sys_tests.list
  log_dir=$build_dir/sys_tests
  cov_dir=$build_dir/sys_coverage/data
else
  test_list=dv/tests.list
  log_dir=$build_dir/tests
  cov_dir=$build_dir/coverage/data
fi
mkdir -p "$log_dir" "$cov_dir"
rm -f "$log_dir"/*.result
[ -z "$only" ] && rm -f "$cov_dir"/*.dat

run_one() {
  local name=$1 build=$2 seed=$3
  local log=$log_dir/${name}_${build}_${seed}.log
  local cov=+verilator+coverage+file+$cov_dir/${name}_${build}_${seed}.dat
  local bin=$build_dir/sim_$build/Vamu_tb
  local args=(+TEST="$name" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed")
  if [ "$test_set" = hn ]; then
    bin=$build_dir/hn_sim_$build/Vamu_hn_tb
    cov=
  elif [ "$test_set" = sys ]; then
    bin=$build_dir/sys_sim_$build/Vamu_sys_tb
    cov=
  fi
  if [[ $name == hn_*_unit ]]; then
    bin=$build_dir/$name/Vamu_${name%_unit}_tb
    bin=${bin/Vhn_/Vamu_hn_}
    args=(+SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed")
  elif [ "$name" = exec_unit ] || [ "$name" = exec_unit_macro ]; then
    bin=$build_dir/$name/Vamu_exec_tb
    args=(+SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed")
  elif [ "$name" = fp_add_unit ]; then
    bin=$build_dir/fp_add_unit/Vamu_fp_add_tb
    args=(+SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed")
  fi
  if [ ! -x "$bin" ]; then
    echo "missing binary $bin" > "$log"
    echo "FAIL" > "$log_dir/${name}_${build}_${seed}.result"
    return
  fi
  timeout 900 "$bin" "${args[@]}" ${cov:+"$cov"} > "$log" 2>&1
  local rc=$?
  [ $rc -eq 124 ] && echo "TIMEOUT after 900 s of wall clock" >> "$log"
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED ${name%_macro}\b" "$log"; then
    echo "PASS" > "$log_dir/${name}_${build}_${seed}.result"
  else
    echo "FAIL" > "$log_dir/${name}_${build}_${seed}.result"
  fi
}
export -f run_one
export log_dir build_dir cov_dir test_set

# The exec unit bench runs as one more test on two seeds, and the FP adder
# bench on one.
{
  grep -v '^\s*#' "$test_list" | grep -v '^\s*$'
  if [ "$test_set" = hn ]; then
    echo "hn_sf_unit unit 1"
    echo "hn_periph_unit unit 1"
    echo "hn_periph_unit unit 2"
    echo "hn_tracker_unit unit 1"
  elif [ "$test_set" = amu ]; then
    echo "exec_unit unit 1"
    echo "exec_unit unit 2"
    echo "exec_unit_macro unit 1"
    echo "fp_add_unit unit 1"
  fi
} | awk -v only="$only" 'only == "" || ($1 == only && !seen++)' > "$log_dir/selected.list"

xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2"' < "$log_dir/selected.list"

known=$(grep -v '^\s*#' dv/known_issues.list 2>/dev/null | awk '{print $1}')
passed=0
failed=0
unexpected=0
while read -r name build seed; do
  result=$(cat "$log_dir/${name}_${build}_${seed}.result" 2>/dev/null || echo FAIL)
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name $build seed $seed"
  else
    failed=$((failed + 1))
    if grep -qx -e "$name" -e "$name@$build" <<< "$known"; then
      echo "FAIL $name $build seed $seed (known issue)"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL $name $build seed $seed (log: $log_dir/${name}_${build}_${seed}.log)"
      grep -m 3 -E "TEST FAILED|Error|error" "$log_dir/${name}_${build}_${seed}.log" | sed 's/^/    /'
    fi
  fi
done < "$log_dir/selected.list"
grep -h "^MEASURE" "$log_dir"/*.log 2>/dev/null | sort -u
echo "tests: $passed passed, $failed failed"
[ $unexpected -eq 0 ]
