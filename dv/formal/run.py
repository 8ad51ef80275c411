#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TIMEOUT = 1800

# Each proof is one .sby file with its tasks. A harness that also runs in
# Verilator names its top and the sources it needs beside the .sby files.
# The MSHR, rename and store queue proofs are bounded, at depths 16, 7 and
# 12 as their .sby files set, and each result line prints its depth. The
# FIFO and wait buffer proofs are unbounded.
PROOFS = {
    "fifo": {
        "sby": "dv/formal/fifo/kok_fifo.sby",
        "tasks": ["prove", "bmc", "cover"],
        "simulate": "kok_fifo_formal",
        "sim_sources": ["rtl/common/kok_fifo.sv", "rtl/check/kok_fifo_check.sv",
                        "dv/formal/fifo/kok_fifo_formal.sv"],
    },
    "mshr": {
        "sby": "dv/formal/mshr/kok_lbuf_mshr.sby",
        "tasks": ["bmc", "cover"],
        "simulate": None,
        "sim_sources": [],
    },
    "rename": {
        "sby": "dv/formal/rename/kok_rename.sby",
        "tasks": ["bmc", "cover"],
        "simulate": None,
        "sim_sources": [],
    },
    "wait": {
        "sby": "dv/formal/wait/kok_lbuf_wait.sby",
        "tasks": ["prove", "cover"],
        "simulate": None,
        "sim_sources": [],
    },
    "stq": {
        "sby": "dv/formal/stq/kok_vlsu_stq.sby",
        "tasks": ["bmc", "cover"],
        "simulate": None,
        "sim_sources": [],
    },
}

# Deliberate test bugs: each is written into a copy of one design file and
# must make its proof fail. None of them is a switch in the design.
PLANTED = [
    ("fifo", "prove", "pointer-skips-wrap", "rtl/common/kok_fifo.sv",
     "return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;",
     "return ptr + 1'b1;"),
    ("fifo", "bmc", "count-ignores-ready", "rtl/common/kok_fifo.sv",
     "count <= count + COUNT_W'(push) - COUNT_W'(pop);",
     "count <= count + COUNT_W'(push_valid) - COUNT_W'(pop);"),
    ("mshr", "bmc", "join-ignores-line", "rtl/lbuf/kok_lbuf_mshr.sv",
     "join_match[i]  = valid[i] && open[i] && (line[i] == lookup_line);",
     "join_match[i]  = valid[i] && open[i] && (line[i] != lookup_line);"),
    ("rename", "bmc", "restore-keeps-squashed", "rtl/rename/kok_rename.sv",
     "draining  <= (draining & ~drained) | release_set | reclaim_set;",
     "draining  <= (draining & ~drained) | release_set;"),
    ("wait", "prove", "replay-ignores-wake", "rtl/lbuf/kok_lbuf_wait.sv",
     "assign pick_mask[0] = ready;",
     "assign pick_mask[0] = valid & ~in_flight;"),
    ("stq", "bmc", "filter-keeps-older-store", "rtl/vlsu/kok_vlsu_stq.sv",
     "f_last[push_match_idx]  <= sq_push;",
     "f_last[push_match_idx]  <= f_last[push_match_idx];"),
]


def sby_files(sby):
    text = Path(sby).read_text()
    section = text.split("[files]", 1)[1]
    return [line.strip() for line in section.splitlines() if line.strip() and not line.startswith("[")]


def sby_options(sby, task):
    """Mode and depth of one task, for the report."""
    mode, depth = None, None
    for line in Path(sby).read_text().splitlines():
        found = re.match(rf"^(?:{task}:\s*)?(mode|depth)\s+(\S+)$", line.strip())
        if found and (line.strip().startswith(f"{task}:") or ":" not in line.split()[0]):
            if found.group(1) == "mode":
                mode = found.group(2)
            else:
                depth = found.group(2)
    return mode, depth


def run_sby(root, sby, task, prefix):
    # Two tasks of one proof under one prefix share SymbiYosys's status
    # database, and run side by side they can fail to open it, so each task
    # gets its own folder.
    Path(prefix).parent.mkdir(parents=True, exist_ok=True)
    command = ["sby", "-f", "--prefix", str(prefix), sby, task]
    try:
        result = subprocess.run(command, cwd=root, capture_output=True, text=True, timeout=TIMEOUT,
                                env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return "TIMEOUT", ""
    log = result.stdout + result.stderr
    folder = Path(f"{prefix}_{task}")
    for status in ("PASS", "FAIL", "ERROR", "UNKNOWN"):
        if (folder / status).exists():
            return status, log
    return "ERROR", log


def simulate(name, proof, out):
    folder = out / f"sim-{name}"
    build = subprocess.run(
        ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         f"-DHARNESS={proof['simulate']}", "--top-module", "kok_formal_sim", "-Mdir", str(folder),
         *proof["sim_sources"], "dv/formal/sim/kok_formal_sim.sv"],
        capture_output=True, text=True)
    if build.returncode != 0:
        return False, build.stdout[-2000:] + build.stderr[-2000:]
    run = subprocess.run([str(folder / "Vkok_formal_sim"), "+verilator+seed+1", "+cycles=200000"],
                         capture_output=True, text=True)
    text = run.stdout + run.stderr
    return run.returncode == 0 and "formal-sim:" in text and "Assertion failed" not in text, text


def planted_run(root, out, proof, task, label, path, old, new):
    copy = out / f"bug-{label}"
    if copy.exists():
        shutil.rmtree(copy)
    for source in sby_files(proof["sby"]) + [proof["sby"]]:
        (copy / source).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy(root / source, copy / source)
    target = copy / path
    text = target.read_text()
    if text.count(old) != 1:
        return None
    target.write_text(text.replace(old, new))
    status, _ = run_sby(copy, proof["sby"], task, copy / "run")
    return status


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs and their deliberate bugs.")
    parser.add_argument("out", type=Path)
    parser.add_argument("--proofs", nargs="*", default=None)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("FORMAL_JOBS", "2")))
    args = parser.parse_args()

    root = Path.cwd()
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    names = args.proofs or list(PROOFS)
    for name in names:
        if name not in PROOFS:
            print(f"FAIL   unknown proof {name}")
            sys.exit(1)
    passed, failed = 0, 0

    def report(ok, text):
        nonlocal passed, failed
        passed += ok
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'}   {text}", flush=True)

    # Every check is started at once on the pool, and the results are
    # reported in a fixed order.
    pool = ThreadPoolExecutor(max_workers=max(1, args.jobs))
    checks = []

    # PROOFS
    for name in names:
        proof = PROOFS[name]
        for task in proof["tasks"]:
            checks.append(("proof", name, task, pool.submit(run_sby, root, proof["sby"], task, out / task / name)))

    # SIMULATION OF THE SAME PROPERTIES
        if proof["simulate"]:
            checks.append(("simulate", name, None, pool.submit(simulate, name, proof, out)))

    # DELIBERATE BUGS
    for name, task, label, path, old, new in PLANTED:
        if name not in names:
            continue
        checks.append(("planted", name, (task, label, path),
                       pool.submit(planted_run, root, out, PROOFS[name], task, label, path, old, new)))

    for kind, name, detail, future in checks:
        proof = PROOFS[name]
        if kind == "proof":
            status, log = future.result()
            mode, depth = sby_options(proof["sby"], detail)
            bound = "unbounded" if mode == "prove" else f"depth {depth}"
            report(status == "PASS", f"{name} {detail} ({mode}, {bound}): {status}")
            if status != "PASS":
                print("\n".join(log.splitlines()[-15:]))
        elif kind == "simulate":
            ok, log = future.result()
            report(ok, f"{name} in Verilator, 200000 random cycles")
            if not ok:
                print(log[-2000:])
        else:
            task, label, path = detail
            status = future.result()
            if status is None:
                report(False, f"{name} bug {label}: its line is not found once in {path}")
            else:
                report(status == "FAIL", f"{name} bug {label} caught by {task}: {status}")

    pool.shutdown()
    print(f"formal: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
