#!/usr/bin/env python3
import pathlib
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
BUILD = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/model").resolve()
TIMEOUT = 300

MODELS = ["kok_messages"]

# Deliberate test bugs: each is applied to a copy of its model and must make the check fail.
PLANTED = [
    ("kok_messages", "store-overtakes-older-load",
     " & !older_op_waiting(i, STORE) & !older_load_unaccepted(i)",
     " & !older_op_waiting(i, STORE)",
     "load returned data older or newer than program order allows"),
    ("kok_messages", "read-ignores-pending-write",
     "& mshrs[m].state = M_FREE & !write_awaiting_b(ops[i].line)",
     "& mshrs[m].state = M_FREE",
     "read and write of one line outstanding together"),
    ("kok_messages", "errored-fill-allocates",
     "if mshrs[m].allocate & !failed & find_slot",
     "if mshrs[m].allocate & find_slot",
     "a resident line matches memory or a write in flight"),
    ("kok_messages", "write-error-keeps-line",
     "      if failed then\n        s := find_slot(ops[i].line);\n"
     "        if s < BUFFER_LINES then slots[s].valid := false; endif;\n      endif;\n",
     "",
     "a resident line matches memory or a write in flight"),
]


def check(name, text):
    source = BUILD / f"{name}.m"
    source.write_text(text)
    subprocess.run(["rumur", "--threads", "2", "--deadlock-detection", "off",
                    "--output", str(BUILD / f"{name}.c"), str(source)], check=True)
    subprocess.run(["cc", "-O2", "-mcx16", "-o", str(BUILD / name), str(BUILD / f"{name}.c"),
                    "-lpthread"], check=True)
    try:
        run = subprocess.run([str(BUILD / name)], capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return False, "timed out", []
    (BUILD / f"{name}.out").write_text(run.stdout + run.stderr)
    states = [line.strip() for line in run.stdout.splitlines() if "rules fired in" in line]
    return run.returncode == 0 and "No error found" in run.stdout, run.stdout, states


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    failures = 0
    for model in MODELS:
        passed, output, states = check(model, (HERE / f"{model}.m").read_text())
        print(f"{model}: {'pass' if passed else 'FAIL'} {states[-1] if states else ''}")
        failures += not passed
    for model, name, old, new, expected in PLANTED:
        text = (HERE / f"{model}.m").read_text()
        if text.count(old) != 1:
            print(f"{model}/{name}: FAIL, the text to replace is not found exactly once")
            failures += 1
            continue
        passed, output, _ = check(f"{model}_{name}", text.replace(old, new))
        caught = passed is False and expected in output
        print(f"{model}/{name}: {'caught' if caught else 'MISSED'}")
        failures += not caught
    print(f"{len(MODELS) + len(PLANTED) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
