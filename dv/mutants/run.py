#!/usr/bin/env python3
import argparse
import os
import shlex
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from queue import Empty, Queue

import table

SETTLED = ("equivalent", "waived")
FAILING = ("survived", "timeout", "build-timeout", "no-baseline")
MAX_WAIVED = 2
# A mutant's run may take five times its clean run, and ten minutes at
# least, because the clean run takes the coverage step's models while a
# mutant run of unit-seq builds each later bench when it reaches it. Its
# model build is held only to the test target's build limit, because a build
# that misses the cache is no sign of the fault.
RUN_LIMIT_FACTOR = 5
RUN_LIMIT_MIN = 600.0
BUILD_LIMIT = float(os.environ.get("BUILD_TIMEOUT", "2700"))


def test_environment(work, out):
    """The environment of every build and run in one copy.

    Each testbench runs at its make test length and stops at its first
    failing test or bench. The models are built with the Verilator flags of
    make coverage, so a mutant build finds in ccache every file of the
    instrumented build that CI has just compiled, and compiles only the C++
    that its change touches. The coverage helper then needs a folder for its
    data files.
    """
    helper = work / "dv" / "coverage" / "coverage_file.cpp"
    data = out / "coverage"
    data.mkdir(parents=True, exist_ok=True)
    environment = dict(
        os.environ,
        UNIT_STOP_AT_FAILURE="1",
        COVERAGE_VERILATOR_FLAGS=f"--coverage-line --coverage-user {helper}",
        KOK_COVERAGE_DIR=str(data),
    )
    environment.pop("SOAK", None)
    return environment


# Verilator and make print these only when a build stops, never when a
# simulation fails a check.
BUILD_ERRORS = ("Exiting due to", "No rule to make target")


def joined_units(path):
    if not path.exists():
        return set()
    units = set()
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line.split()[0])
    return units


def copy_repository(root, work):
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(
        root, work, symlinks=True,
        ignore=lambda folder, names: [
            name for name in names
            if Path(folder) == root and name in ("build", "tests", ".git")
        ],
    )


def reuse_coverage_models(root, work, build, tests):
    """Copy the unmutated testbench models of make coverage into a copy.

    They were built from the same sources with the same flags, and copies
    keep their times, so make finds them up to date and the baselines run
    without a build. A source that changed after make coverage is newer than
    its model, which is then built again.
    """
    source = root / "build" / build / "coverage" / "repo" / "build" / build
    copied = []
    for test in tests:
        folder = source / test
        if test.startswith("unit-") and folder.is_dir():
            shutil.copytree(folder, work / "build" / build / test, symlinks=True,
                            dirs_exist_ok=True)
            copied.append(test)
    return copied


def run_make(work, target, build, seed, log, timeout, env=None):
    command = [os.environ.get("MAKE", "make"), "--no-print-directory", "-C", str(work)]
    command += shlex.split(target) + [f"BUILD={build}", f"SEED={seed}"]
    start = time.monotonic()
    with log.open("w") as stream:
        stream.write(" ".join(command) + "\n")
        stream.flush()
        try:
            process = subprocess.run(
                command, stdout=stream, stderr=subprocess.STDOUT, timeout=timeout,
                stdin=subprocess.DEVNULL, env=env,
            )
            status = process.returncode
        except subprocess.TimeoutExpired:
            status = None
    return status, time.monotonic() - start


def build_target(test):
    """The target that builds a testbench's models without running them."""
    return f"{test}-build" if test.startswith("unit-") else None


def run_test(work, test, build, seed, log, run_limit, env=None):
    """Build the models of a test, then run it. Returns (status, build and run seconds)."""
    target = build_target(test)
    build_seconds = 0.0
    if target:
        build_log = log.with_name(log.stem + "-build.log")
        code, build_seconds = run_make(work, target, build, seed, build_log, BUILD_LIMIT, env)
        if code is None:
            return "build-timeout", build_seconds, 0.0
        if code != 0:
            return "not-built", build_seconds, 0.0
    code, run_seconds = run_make(work, test, build, seed, log, run_limit, env)
    if code is None:
        return "timeout", build_seconds, run_seconds
    if code == 0:
        return "passed", build_seconds, run_seconds
    if any(marker in log.read_text(errors="replace") for marker in BUILD_ERRORS):
        return "not-built", build_seconds, run_seconds
    return "failed", build_seconds, run_seconds


def parses(work, build):
    """Whether slang accepts the design as it stands in the copy."""
    command = ["slang", "-q", "-Wnone", "--ignore-unknown-modules", "-f", f"rtl/{build}.f"]
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    return result.returncode == 0, result.stdout + result.stderr


def locate(lines, row):
    """Index of the row's line, following it if the file has moved.

    A line whose text occurs more than once is taken at the match nearest
    the recorded line, and the earlier of two at the same distance.
    """
    def code(text):
        return text.split("//", 1)[0].strip()

    number = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if code(text) == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: (abs(index - number), index))


def mutate(line, row):
    indent = line[: len(line) - len(line.lstrip())]
    code = line.split("//", 1)[0].rstrip()
    comment = line[len(code):]
    return indent + row["new"] + comment


def run_row(work, row, baseline, clean_parse, logs, args, env):
    """Apply one mutant to a copy, run its catching test and restore the file."""
    path = work / row["file"]
    original = path.read_text()
    lines = original.split("\n")
    index = locate(lines, row)
    log = logs / f"{row['id']}.log"
    if baseline[row["test"]] is None:
        status = "no-baseline"
    elif index is None:
        status = "line-gone"
    else:
        lines[index] = mutate(lines[index], row)
        path.write_text("\n".join(lines))
        try:
            parsed, parse_log = parses(work, args.build) if clean_parse else (True, "")
            if not parsed:
                log.write_text(parse_log)
                status = "not-built"
            else:
                limit = max(RUN_LIMIT_MIN, RUN_LIMIT_FACTOR * baseline[row["test"]])
                outcome, _, _ = run_test(work, row["test"], args.build, args.seed, log, limit, env)
                status = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
        finally:
            path.write_text(original)
    where = f"{row['file']}:{index + 1 if index is not None else row['line']}"
    print(f"{status:12} {row['id']} {where} {row['operator']}: {row['new']}", flush=True)
    return status


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table on a copy of the repository.")
    parser.add_argument("--build", default="large")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--root", type=Path, default=Path("."))
    parser.add_argument("--ids", nargs="*", default=None)
    parser.add_argument("--record", action="store_true",
                        help="write each result into the table and drop rows that did not build")
    args = parser.parse_args()

    root = args.root.resolve()
    folder = root / "dv" / "mutants"
    table_path = folder / "mutants.tsv"
    rows = table.read(table_path)
    joined = joined_units(folder / "joined.list")

    # Waivers are capped and each one needs its reason.
    problems = []
    waived = [row for row in rows if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows are waived, at most {MAX_WAIVED} may be")
    for row in rows:
        if row["status"] in SETTLED and not row["note"].strip():
            problems.append(f"{row['id']} is {row['status']} without a reason in its note")

    selected = [
        row for row in rows
        if row["unit"] in joined and (args.ids is None or row["id"] in args.ids)
    ]
    to_run = [row for row in selected if row["status"] not in SETTLED]
    if not selected:
        problems.append("no row of a joined unit is in the table")

    out = root / "build" / args.build / "mutants"
    logs = out / "logs"
    jobs = max(1, int(os.environ.get("MUTANT_JOBS", "1")))
    works = [out / f"repo{worker}" for worker in range(jobs)]
    results = {}

    if to_run:
        print(f"mutants: copying the repository to {out} for {jobs} jobs")
        for work in works:
            copy_repository(root, work)
            # Some testbench rules expect the build folder to exist already.
            (work / "build" / args.build).mkdir(parents=True, exist_ok=True)
        logs.mkdir(parents=True, exist_ok=True)
        envs = [test_environment(work, out) for work in works]
        tests = sorted({row["test"] for row in to_run})
        for work in works:
            reused = reuse_coverage_models(root, work, args.build, tests)
        if reused:
            print(f"mutants: models of make coverage reused for {' '.join(reused)}")

        clean_parse, parse_log = parses(works[0], args.build)
        if not clean_parse:
            problems.append(f"slang rejects the unmutated design:\n{parse_log}")

        # Every catching test must pass on an unmutated copy first.
        baseline = {}

        # The clean run sets each test's run limit. Its model builds also fill
        # the cache for the mutant builds.
        def run_baseline(worker):
            for test in tests[worker::jobs]:
                log = logs / f"baseline-{test.replace(' ', '_')}.log"
                outcome, build_seconds, run_seconds = run_test(
                    works[worker], test, args.build, args.seed, log, 3600, envs[worker])
                baseline[test] = run_seconds if outcome == "passed" else None
                state = (f"passed, built in {build_seconds:.0f} s, ran in {run_seconds:.0f} s"
                         if outcome == "passed" else f"FAILED ({outcome})")
                print(f"mutants: baseline {test} {state}, log {log}", flush=True)

        # Rows of the slowest tests start first, so that no worker is left with
        # a long row at the end.
        queue = Queue()

        def run_rows(worker):
            while True:
                try:
                    row = queue.get_nowait()
                except Empty:
                    return
                results[row["id"]] = run_row(works[worker], row, baseline, clean_parse, logs, args,
                                             envs[worker])

        with ThreadPoolExecutor(max_workers=jobs) as pool:
            list(pool.map(run_baseline, range(jobs)))
        for row in sorted(to_run, key=lambda row: -(baseline.get(row["test"]) or 0.0)):
            queue.put(row)
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            list(pool.map(run_rows, range(jobs)))

    # RESULTS
    # A waived or equivalent row is not run, because its mutant is known to
    # survive. Only its line is looked for.
    for row in selected:
        if row["status"] in SETTLED:
            path = root / row["file"]
            lines = path.read_text().split("\n") if path.exists() else []
            if locate(lines, row) is None:
                results[row["id"]] = "line-gone"
                print(f"{'line-gone':12} {row['id']} {row['file']}:{row['line']}")
            else:
                print(f"{row['status']:12} {row['id']} {row['note']}")
    counts = {}
    for status in results.values():
        counts[status] = counts.get(status, 0) + 1
    settled = sum(1 for row in selected
                  if row["status"] in SETTLED and row["id"] not in results)
    failing = sum(counts.get(name, 0) for name in FAILING)
    dropped = counts.get("not-built", 0) + counts.get("line-gone", 0)

    if args.record and results:
        kept = []
        for row in rows:
            status = results.get(row["id"])
            if status in ("not-built", "line-gone"):
                print(f"mutants: dropped {row['id']} from the table ({status})")
                continue
            if status:
                row["status"] = status
            kept.append(row)
        table.write(table_path, kept)

    for problem in problems:
        print(f"ERROR  {problem}")
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"mutants: {summary or 'none run'}, {settled} equivalent or waived, {dropped} to drop")
    print(f"{counts.get('killed', 0) + settled} passed, {failing + len(problems)} failed")
    sys.exit(1 if failing or problems else 0)


if __name__ == "__main__":
    main()
