#!/usr/bin/env bash
set -uo pipefail

: "${BUILD:?}" "${SEED:?}" "${MAKE:=make}"
TEST_JOBS=${TEST_JOBS:-$(nproc)}
root=$PWD
out=$root/build/$BUILD/coverage
work=$out/repo
data=$out/data

# COPY
# The coverage builds live in their own copy, so they never replace the
# test builds of build/$BUILD.
rm -rf "$out"
mkdir -p "$work" "$data"
tar -C "$root" --exclude=./build --exclude=./tests --exclude=./.git -cf - . | tar -C "$work" -xf -

# INSTRUMENTED RUN
# Every unit testbench and kok_sim are built with line, branch and
# cover-point coverage. The helper gives each run its own data file.
helper=$work/dv/coverage/coverage_file.cpp
export KOK_COVERAGE_DIR=$data
# Instrumented builds take longer, so they get twice the test target's
# build limit unless one is given.
export BUILD_TIMEOUT=${BUILD_TIMEOUT:-5400}
export COVERAGE_VERILATOR_FLAGS="--coverage-line --coverage-user $helper"
export COVERAGE_SIM_FLAGS="--coverage-line --coverage-user $helper $work/dv/coverage/kok_cover.sv"
# The test verdict of this run stands for make test of the build, so CI
# runs the small build's tests once, instrumented. Every unit testbench
# runs, also those that make test of the build leaves to make soak.
echo "coverage: make test BUILD=$BUILD SEED=$SEED ALL_UNITS=1 in $work"
(cd "$work" && TEST_JOBS=$TEST_JOBS "$MAKE" --no-print-directory test BUILD="$BUILD" SEED="$SEED" ALL_UNITS=1) \
  2>&1 | tee "$out/test.log"
test_status=${PIPESTATUS[0]}

# MERGE AND REPORT
shopt -s nullglob
files=("$data"/*.dat)
if ((${#files[@]} == 0)); then
  echo "coverage: FAIL no run wrote coverage data"
  exit 1
fi
echo "coverage: merging ${#files[@]} data files"
verilator_coverage --write "$out/merged.dat" "${files[@]}" >/dev/null || exit 1
verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >/dev/null || exit 1
python3 "$root/scripts/coverage_report.py" --data "$out/merged.dat" \
  --exclusions "$root/dv/coverage/exclusions.list" --cover-points "$root/dv/coverage/cover_points.list" \
  --known-missed "$root/dv/coverage/known_missed.list" \
  | tee "$out/summary.txt"
report_status=${PIPESTATUS[0]}
echo "coverage: annotated sources in $out/annotated"

if ((test_status != 0)); then
  echo "coverage: FAIL make test failed in the instrumented copy, log $out/test.log"
  exit 1
fi
exit "$report_status"
