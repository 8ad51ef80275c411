#!/usr/bin/env bash
set -uo pipefail

: "${BUILD:?}" "${SEED:?}" "${MAKE:=make}"
TESTS=${TESTS:-}
UNITS=${UNITS:-}
# The soak target runs the release list and the testbenches at full length.
TEST_LIST=${TEST_LIST:-dv/tests/tests.list}
SOAK=${SOAK:-}
TEST_TIMEOUT=${TEST_TIMEOUT:-900}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-2700}
# One job per core, and no more than one per 2 GB of available memory,
# which a large-build model compile can reach.
if [[ -z ${TEST_JOBS:-} ]]; then
  TEST_JOBS=$(nproc)
  memory_jobs=$(awk '/^MemAvailable:/ {print int($2 / 2097152)}' /proc/meminfo)
  ((memory_jobs < TEST_JOBS)) && TEST_JOBS=$memory_jobs
  ((TEST_JOBS >= 1)) || TEST_JOBS=1
fi

build_dir=build/$BUILD
log_dir=$build_dir/logs
result_dir=$log_dir/results
test_list=$TEST_LIST
known_list=dv/tests/known_failing.list
rm -rf "$result_dir"
mkdir -p "$log_dir" "$result_dir"

# Sub-makes run with their own job counts, not from a caller's job server.
sub_make() {
  MAKEFLAGS= MFLAGS= "$MAKE" --no-print-directory "$@" BUILD="$BUILD" SEED="$SEED"
}

passed=0
failed=0
counted_failure=0
known=0
declare -A known_reason=()
declare -A known_seen=()
known_lines=()

# KNOWN FAILURES
# An entry allows one missed figure of one test on one build. Nothing else
# that goes wrong in that run, and nothing on another build, is allowed.
if [[ -f $known_list ]]; then
  while read -r line; do
    read -r name build figure reason <<<"$line"
    [[ -z $name || $name == \#* ]] && continue
    if [[ ! $build =~ ^(large|small)$ || ! $figure =~ ^[a-z-]+:[0-9]+$ || -z $reason ]]; then
      echo "FAIL   $known_list: '$line' needs a build, a figure and a reason"
      failed=$((failed + 1))
      continue
    fi
    known_reason["$name $build $figure"]=$reason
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

# One result line per test. A run whose only failure is missed figures, each
# listed for this build, is counted apart and does not fail make test. A
# listed figure that a run meets is pointed out.
report() {
  local name=$1 pass=$2 fail=$3 note=$4 missed=${5:-} log=${6:-}
  local test=${name%% *} figure entry unlisted=()
  counted_failure=0
  for entry in "${!known_reason[@]}"; do
    [[ $entry == "$test $BUILD "* && -f $log ]] || continue
    figure=${entry##* }
    grep -qE "^figure $figure " "$log" || continue
    known_seen[$entry]=1
    if grep -qE "^figure $figure .*, met$" "$log"; then
      note="$note, $figure met but listed as known failing"
    fi
  done
  if [[ -n $missed ]]; then
    for figure in $missed; do
      [[ -v known_reason["$test $BUILD $figure"] ]] || unlisted+=("$figure")
    done
    if ((${#unlisted[@]} == 0)); then
      known=$((known + fail))
      passed=$((passed + pass))
      for figure in $missed; do
        known_lines+=("$name: $figure: ${known_reason["$test $BUILD $figure"]}")
      done
      echo "KNOWN  $name ($note)"
      return
    fi
    note="$note, not listed as known failing on the $BUILD build: ${unlisted[*]}"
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
  [[ -f $1 ]] || return 0
  echo "------ last lines of $1"
  tail -n 15 "$1"
  echo "------"
}

# Each job leaves its counts, note, log and missed figures in a result file,
# which the summary reads in list order once every job has ended.
record() {
  printf '%s\n%s\n%s\n%s\n%s\n' "$2" "$3" "$4" "$5" "${6:-}" >"$result_dir/$1.result"
}

# UNIT TESTBENCHES
# Each testbench closes with "unit-<name>: N passed, N failed". Its counts
# are added in, and a run without that line is a failure. A testbench target
# builds its model too, so it gets the build limit.
run_unit() {
  local name=unit-$1 log=$log_dir/unit-$1.log start=$SECONDS
  timeout -k 10 "$BUILD_TIMEOUT" env MAKEFLAGS= MFLAGS= "$MAKE" --no-print-directory "$name" \
    BUILD="$BUILD" SEED="$SEED" SOAK="$SOAK" >"$log" 2>&1
  local status=$? line unit_pass unit_fail note
  local seconds=$((SECONDS - start))
  line=$(grep -E "^$name: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if [[ -z $line ]]; then
    if ((status == 124)); then
      record "$name" 0 1 "timed out after $BUILD_TIMEOUT s, log $log" "$log"
    else
      record "$name" 0 1 "exit $status without a closing line, log $log" "$log"
    fi
    return
  fi
  unit_pass=$(sed -E 's/.*: ([0-9]+) passed.*/\1/' <<<"$line")
  unit_fail=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$line")
  note="$unit_pass passed, $unit_fail failed, $seconds s, log $log"
  if ((status != 0 && unit_fail == 0)); then
    unit_fail=1
    note="exit $status after $note"
  elif ((status == 0 && unit_pass + unit_fail == 0)); then
    record "$name" 0 1 "ran no test, log $log" "$log"
    return
  fi
  record "$name" "$unit_pass" "$unit_fail" "$note" "$log"
}

# HARNESS AND PROGRAMS
run_harness() {
  local log=$log_dir/kok_sim.log
  if timeout -k 10 "$BUILD_TIMEOUT" env MAKEFLAGS= MFLAGS= "$MAKE" --no-print-directory \
    "$build_dir/kok_sim" BUILD="$BUILD" SEED="$SEED" SIM_JOBS="$TEST_JOBS" >"$log" 2>&1; then
    record kok_sim 1 0 ok "$log"
  else
    record kok_sim 0 1 "kok_sim did not build, log $log" "$log"
  fi
}

# Each program is built by one job only, so no two jobs write the same file.
run_program() {
  local log=$log_dir/$1-program.log
  if sub_make "tests/$1.elf" "tests/$1.commits" >"$log" 2>&1; then
    record "program-$1" 1 0 ok "$log"
  else
    record "program-$1" 0 1 "test program did not build, log $log" "$log"
  fi
}

# TOP-LEVEL TESTS
# A test may be listed more than once with different options, so each line
# gets its own log.
run_program_test() {
  local i=$1 name=${names[$1]} options=${options[$1]}
  local label="$name${options:+ $options}" log=$log_dir/$name-$(($1 + 1)).log start=$SECONDS
  local harness program
  harness=$(sed -n 3p "$result_dir/kok_sim.result")
  program=$(sed -n 3p "$result_dir/program-$name.result")
  if [[ $harness != ok ]]; then
    record "test-$i" 0 1 "not run, $harness" ""
    return
  fi
  if [[ $program != ok ]]; then
    record "test-$i" 0 1 "$program" "$log_dir/$name-program.log"
    return
  fi
  # shellcheck disable=SC2086
  timeout -k 10 "$TEST_TIMEOUT" "./$build_dir/kok_sim" --elf "tests/$name.elf" \
    --commits "tests/$name.commits" $options --seed "$SEED" >"$log" 2>&1
  local status=$? seconds=$((SECONDS - start)) closing missed
  # Exit status 3 means that every check passed and only the figures named
  # on the closing line were missed.
  closing=$(grep -E '^kok_sim: (PASS|FAIL|MISSED) ' "$log" | tail -n 1)
  if ((status == 0)); then
    record "test-$i" 1 0 "$seconds s, log $log" "$log"
  elif ((status == 3)) && [[ $closing =~ ^kok_sim:\ MISSED\ ([^,]+), ]]; then
    missed=${BASH_REMATCH[1]}
    record "test-$i" 0 1 "missed $missed, $seconds s, log $log" "$log" "$missed"
  elif ((status == 124)); then
    record "test-$i" 0 1 "timed out after $TEST_TIMEOUT s, log $log" "$log"
  else
    record "test-$i" 0 1 "exit $status, log $log" "$log"
  fi
}

# JOB LIST
units=()
for unit in $UNITS; do
  selected "unit-$unit" && units+=("$unit")
done

# A line of tests.list that starts with @small repeats a program of the
# list in another configuration. The small build runs it in make test, and
# the other builds run it in make soak.
names=()
options=()
read_list() {
  local file=$1 take=$2 name rest small
  while read -r name rest; do
    [[ -z $name || $name == \#* ]] && continue
    small=0
    if [[ $name == @small ]]; then
      small=1
      read -r name rest <<<"$rest"
    fi
    case $take in
      build) ((small == 0)) || [[ $BUILD == small ]] || continue ;;
      small) ((small == 1)) || continue ;;
    esac
    selected "$name" || continue
    names+=("$name")
    options+=("$rest")
  done <"$file"
}
if [[ -f $test_list ]]; then
  read_list "$test_list" build
  if [[ -n $SOAK && $BUILD != small && -f dv/tests/tests.list ]]; then
    read_list dv/tests/tests.list small
  fi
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
fi
if [[ -n $harness_error ]]; then
  echo "ERROR  $harness_error"
  ((${#names[@]} == 0)) && failed=$((failed + 1))
fi

# The harness build is the longest job, so it goes first. The model's own
# testbench replays every program, so it waits until they are built.
programs=($(printf '%s\n' "${names[@]}" | sort -u))
pending=()
top_level=0
if [[ -z $harness_error ]] && ((${#names[@]} > 0)); then
  top_level=1
  pending+=(harness)
  for name in "${programs[@]}"; do
    pending+=("program:$name")
  done
fi
for unit in "${units[@]}"; do
  pending+=("unit:$unit")
done
if ((top_level)); then
  for i in "${!names[@]}"; do
    pending+=("test:$i")
  done
fi

ready() {
  local name
  case $1 in
    unit:model)
      ((top_level)) || return 0
      for name in "${programs[@]}"; do
        [[ -f $result_dir/program-$name.result ]] || return 1
      done
      ;;
    test:*) [[ -f $result_dir/kok_sim.result && -f $result_dir/program-${names[${1#test:}]}.result ]] ;;
    *) return 0 ;;
  esac
}

# Each job runs in its own subshell, so the children's times that it prints
# at the end are the processor time of that job alone.
start_job() {
  case $1 in
    harness) run_harness ;;
    program:*) run_program "${1#program:}" ;;
    unit:*) run_unit "${1#unit:}" ;;
    test:*) run_program_test "${1#test:}" ;;
  esac
  local file=$result_dir/${1//[:\/]/-}.cpu
  times >"$file"
  cpu_seconds "$1" "$file"
}

# The builtin writes to a file because in a pipe or a command substitution it
# would run in a new subshell, whose children's times start at zero.
cpu_seconds() {
  local label=$1 file=$2 user system
  read -r user system < <(tail -n 1 "$file")
  if [[ $label == test:* ]]; then
    label="${names[${label#test:}]}${options[${label#test:}]:+ ${options[${label#test:}]}}"
  fi
  awk -v u="$user" -v s="$system" -v l="$label" 'function sec(t, m) {
      m = t; sub(/m.*/, "", m); sub(/^[0-9]+m/, "", t); sub(/s$/, "", t); return 60 * m + t }
    BEGIN { printf "%.1f %s\n", sec(u) + sec(s), l }' >"$file"
}

# SCHEDULER
# Jobs start in list order as soon as their inputs exist, up to TEST_JOBS
# at a time.
while ((${#pending[@]} > 0)); do
  waiting=()
  for job in "${pending[@]}"; do
    if (($(jobs -rp | wc -l) < TEST_JOBS)) && ready "$job"; then
      start_job "$job" &
    else
      waiting+=("$job")
    fi
  done
  pending=("${waiting[@]}")
  if ((${#pending[@]} > 0)); then
    if [[ -z $(jobs -rp) ]]; then
      sleep 1
    else
      wait -n
    fi
  fi
done
wait

# RESULTS
# A job that left no result file ended abnormally and counts as a failure.
read_result() {
  local file=$result_dir/$2.result
  if [[ ! -f $file ]]; then
    report "$1" 0 1 "the runner recorded no result"
    return
  fi
  local lines
  mapfile -t lines <"$file"
  report "$1" "${lines[0]}" "${lines[1]}" "${lines[2]}" "${lines[4]:-}" "${lines[3]}"
  show_tail "${lines[3]}"
  # Measured figures are shown whether or not they meet their target.
  if [[ -f ${lines[3]} ]]; then
    grep -E '^figure ' "${lines[3]}" | sed 's/^/       /'
  fi
}

for unit in "${units[@]}"; do
  read_result "unit-$unit" "unit-$unit"
done
if ((top_level)); then
  if [[ $(sed -n 3p "$result_dir/kok_sim.result" 2>/dev/null) != ok ]]; then
    echo "ERROR  kok_sim did not build, log $log_dir/kok_sim.log"
    counted_failure=1
    show_tail "$log_dir/kok_sim.log"
  fi
  for i in "${!names[@]}"; do
    read_result "${names[$i]}${options[$i]:+ ${options[$i]}}" "test-$i"
  done
elif [[ -n $harness_error ]]; then
  for i in "${!names[@]}"; do
    report "${names[$i]}${options[$i]:+ ${options[$i]}}" 0 1 "not run, $harness_error"
  done
fi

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

# A listed figure that no run of its test measured on this build is pointed
# out, because the entry no longer matches anything.
for entry in "${!known_reason[@]}"; do
  read -r name build figure <<<"$entry"
  [[ $build == "$BUILD" && " ${names[*]} " == *" $name "* ]] || continue
  [[ -v known_seen[$entry] ]] && continue
  echo "NOTE   $known_list lists $figure of $name, which no run measured"
done

# SUMMARY
# Processor seconds of every job, longest first.
cat "$result_dir"/*.cpu 2>/dev/null | sort -rn >"$log_dir/cpu.txt"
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
