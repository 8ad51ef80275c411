#!/usr/bin/env python3
import pathlib
import re
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
BUILD = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/model").resolve()
TIMEOUT = 300

# Each check runs one model source with some of its constants changed and
# some text added. The lookup pipeline with one buffer line is the smallest
# size at which a fill must evict a line that a hit or a store update is
# using. With three memory lines a fill must choose between two held lines,
# which is where the temporal bit orders victims, so only that size can
# cover it. Rumur fails a cover that is never hit.
PASS_OVER_COVER = (
    "    -- victim order cover, added at three memory lines\n",
    "    cover \"a fill passes over a temporal least recently used line\"\n"
    "      install != lru & slots[install].valid & slots[lru].valid & slots[lru].temporal;\n",
)

# With one buffer line a fill can never take the line installed in the cycle
# before, so only the two-line model can cover back-to-back installs.
CONSECUTIVE_COVER = (
    "  -- consecutive install cover, added at two buffer lines\n",
    "  cover \"fills install in consecutive cycles\" install < SLOTS & last_install < SLOTS;\n",
)

MODELS = {
    "kok_messages": ("kok_messages", {}, []),
    "kok_lookup": ("kok_lookup", {}, [CONSECUTIVE_COVER]),
    "kok_lookup_one_line": ("kok_lookup", {"SLOTS": "1"}, []),
    "kok_lookup_three_lines": ("kok_lookup", {"LINES": "3"}, [PASS_OVER_COVER]),
}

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
    ("kok_lookup_one_line", "victim-ignores-lookup-hit",
     "        if victim_first != hit_slot & victim_first != store_hit",
     "        if victim_first != store_hit",
     "hit read a line that was replaced"),
    ("kok_lookup_one_line", "install-takes-update-port",
     "      elsif update_valid then\n        fill_starved := true;",
     "      elsif false then\n        fill_starved := true;",
     "store update landed on another line"),
    ("kok_lookup", "victim-keeps-installed-line",
     "  first := first_choice(install);",
     "  first := first_choice(SLOTS);",
     "a fill replaced the line installed in the cycle before"),
    ("kok_lookup", "store-passes-waiting-load",
     "    store_go := !mshr_of_line(line) & !wait_of_line(line)",
     "    store_go := !mshr_of_line(line)",
     "load returned data other than program order gives"),
    ("kok_lookup", "lookup-ignores-pending-write",
     "    look_wait_write := write_pending(line);",
     "    look_wait_write := false;",
     "read returned while a write of its line awaits B"),
    # A join of a popped MSHR meets the entry freed in the same cycle, and
    # its touch update reads the freed fields before any invariant is checked.
    ("kok_lookup", "join-after-pop",
     "    mshrs[completed[0]].joinable := false;\n",
     "",
     "read of undefined value in mshrs[m].fresh"),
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


def source(model):
    """The model's text with its constants changed and text added as MODELS lists them."""
    name, constants, additions = MODELS[model]
    text = (HERE / f"{name}.m").read_text()
    for constant, value in constants.items():
        text, count = re.subn(rf"^(\s*{constant}:\s*)\d+;", rf"\g<1>{value};", text, flags=re.M)
        if count != 1:
            raise SystemExit(f"{model}: constant {constant} is not declared once in {name}.m")
    for marker, addition in additions:
        if text.count(marker) != 1:
            raise SystemExit(f"{model}: marker {marker.strip()} is not found once in {name}.m")
        text = text.replace(marker, marker + addition)
    return text


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    failures = 0
    for model in MODELS:
        passed, output, states = check(model, source(model))
        print(f"{model}: {'pass' if passed else 'FAIL'} {states[-1] if states else ''}")
        failures += not passed
    for model, name, old, new, expected in PLANTED:
        text = source(model)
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
