#!/usr/bin/env bash
set -uo pipefail

: "${BUILD:?}" "${SEED:?}" "${MAKE:=make}"
TESTS=${TESTS:-}
UNITS=${UNITS:-}
TEST_TIMEOUT=${TEST_TIMEOUT:-900}

build_dir=build/$BUILD
log_dir=$build_dir/logs
test_list=dv/tests/tests.list
known_list=dv/tests/known_failing.list
mkdir -p "$log_dir"

passed=0
failed=0
counted_failure=0
known=0
declare -A known_reason=()
known_lines=()

# KNOWN FAILURES
if [[ -f $known_list ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known_reason[$name]=${reason:-no reason given}
  done <"$known_list"
fi

selected() {
  [[ -z $TESTS ]] && return 0
  local name
  for name in $TESTS; do
    [[ $name == "$1" ]] && return 0
  done
  return 1
}

# One result line per test. A known failure is counted apart and does not
# fail the run, and a listed test that passes is pointed out.
report() {
  local name=$1 pass=$2 fail=$3 note=$4
  local key=${name%% *}
  counted_failure=0
  if [[ -v known_reason[$key] ]]; then
    if ((fail > 0)); then
      known=$((known + fail))
      passed=$((passed + pass))
      known_lines+=("$name: ${known_reason[$key]}")
      echo "KNOWN  $name ($note)"
      return
    fi
    note="$note, listed as known failing"
  fi
  passed=$((passed + pass))
  failed=$((failed + fail))
  if ((fail > 0)); then
    counted_failure=1
    echo "FAIL   $name ($note)"
  else
    echo "PASS   $name ($note)"
  fi
}

show_tail() {
  ((counted_failure)) || return 0
  echo "------ last lines of $1"
  tail -n 15 "$1"
  echo "------"
}

# UNIT TESTBENCHES
# Each testbench closes with "unit-<name>: N passed, N failed". Its counts
# are added in, and a run without that line is a failure.
for unit in $UNITS; do
  name=unit-$unit
  selected "$name" || continue
  log=$log_dir/$name.log
  timeout -k 10 "$TEST_TIMEOUT" "$MAKE" --no-print-directory "$name" \
    BUILD="$BUILD" SEED="$SEED" >"$log" 2>&1
  status=$?
  line=$(grep -E "^$name: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if [[ -z $line ]]; then
    if ((status == 124)); then
      report "$name" 0 1 "timed out after $TEST_TIMEOUT s, log $log"
    else
      report "$name" 0 1 "exit $status without a closing line, log $log"
    fi
    show_tail "$log"
    continue
  fi
  unit_pass=$(sed -E 's/.*: ([0-9]+) passed.*/\1/' <<<"$line")
  unit_fail=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$line")
  note="$unit_pass passed, $unit_fail failed, log $log"
  if ((status != 0 && unit_fail == 0)); then
    unit_fail=1
    note="exit $status after $note"
  elif ((status == 0 && unit_pass + unit_fail == 0)); then
    report "$name" 0 1 "ran no test, log $log"
    show_tail "$log"
    continue
  fi
  report "$name" "$unit_pass" "$unit_fail" "$note"
  show_tail "$log"
done

# TOP-LEVEL TESTS
names=()
options=()
if [[ -f $test_list ]]; then
  while read -r name rest; do
    [[ -z $name || $name == \#* ]] && continue
    selected "$name" || continue
    names+=("$name")
    options+=("$rest")
  done <"$test_list"
fi

harness_error=
if [[ ! -f $test_list ]]; then
  echo "FAIL   $test_list is missing"
  failed=$((failed + 1))
elif [[ -z $TESTS ]] && ((${#names[@]} == 0)); then
  echo "FAIL   $test_list names no test"
  failed=$((failed + 1))
elif [[ ! -f dv/sim/sim.mk ]]; then
  harness_error="dv/sim/sim.mk is missing, so kok_sim cannot be built"
elif [[ ! -f dv/tests/tests.mk ]]; then
  harness_error="dv/tests/tests.mk is missing, so no test program can be built"
elif ((${#names[@]} > 0)); then
  if ! timeout -k 10 "$TEST_TIMEOUT" "$MAKE" --no-print-directory "$build_dir/kok_sim" \
    BUILD="$BUILD" SEED="$SEED" >"$log_dir/kok_sim.log" 2>&1; then
    harness_error="kok_sim did not build, log $log_dir/kok_sim.log"
    counted_failure=1
    show_tail "$log_dir/kok_sim.log"
  fi
fi
if [[ -n $harness_error ]]; then
  echo "ERROR  $harness_error"
  ((${#names[@]} == 0)) && failed=$((failed + 1))
fi

# A test may be listed more than once with different options, so each line
# gets its own log and its program is built once.
declare -A built=()
for i in "${!names[@]}"; do
  name=${names[$i]}
  label="$name${options[$i]:+ ${options[$i]}}"
  log=$log_dir/$name-$((i + 1)).log
  if [[ -n $harness_error ]]; then
    report "$label" 0 1 "not run, $harness_error"
    continue
  fi
  if [[ ! -v built[$name] ]]; then
    if "$MAKE" --no-print-directory "tests/$name.elf" "tests/$name.commits" \
      BUILD="$BUILD" SEED="$SEED" >"$log_dir/$name-program.log" 2>&1; then
      built[$name]=ok
    else
      built[$name]="test program did not build, log $log_dir/$name-program.log"
    fi
  fi
  if [[ ${built[$name]} != ok ]]; then
    report "$label" 0 1 "${built[$name]}"
    show_tail "$log_dir/$name-program.log"
    continue
  fi
  # shellcheck disable=SC2086
  timeout -k 10 "$TEST_TIMEOUT" "./$build_dir/kok_sim" --elf "tests/$name.elf" \
    --commits "tests/$name.commits" ${options[$i]} --seed "$SEED" >"$log" 2>&1
  status=$?
  if ((status == 0)); then
    report "$label" 1 0 "log $log"
  elif ((status == 124)); then
    report "$label" 0 1 "timed out after $TEST_TIMEOUT s, log $log"
  else
    report "$label" 0 1 "exit $status, log $log"
  fi
  show_tail "$log"
  # Measured figures are shown whether or not they meet their target.
  grep -E '^figure ' "$log" | sed 's/^/       /'
done

# Every name given in TESTS must have run.
for name in $TESTS; do
  if [[ $name == unit-* ]]; then
    [[ " $UNITS " == *" ${name#unit-} "* ]] && continue
  else
    [[ " ${names[*]} " == *" $name "* ]] && continue
  fi
  echo "FAIL   $name is neither a unit testbench nor in $test_list"
  failed=$((failed + 1))
done

# SUMMARY
if ((passed + failed + known == 0)); then
  echo "ERROR  no test ran"
  failed=1
fi
for line in "${known_lines[@]}"; do
  echo "known failing $line"
done
echo "$known known failing"
echo "$passed passed, $failed failed"
((failed == 0))
