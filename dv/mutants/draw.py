#!/usr/bin/env python3
import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

import table

UNITS = ["seq", "rename", "rob", "issue", "lane", "xlu", "vlsu", "lbuf"]

SKIP_START = re.compile(
    r"^(module|endmodule|interface|endinterface|package|endpackage|import|export|"
    r"input|output|inout|parameter|localparam|logic|wire|reg|bit|int|integer|"
    r"typedef|struct|enum|function|endfunction|task|endtask|generate|endgenerate|"
    r"genvar|begin|end|endcase|else\s*begin|default\s*:\s*begin|initial|final|"
    r"assert|assume|cover|property|endproperty|sequence|endsequence|"
    r"always_ff|always_comb|always_latch|always|for|foreach|`)\b"
)
CONSTANT_NAME = re.compile(r"^[A-Z][A-Z0-9_]*\s*=")
DECLARATION = re.compile(
    r"^(?!assign\b|return\b)[A-Za-z_]\w*(::\w+)?\s+(\[[^\]]*\]\s*)*"
    r"[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[;,=]"
)
INSTANCE_PORT = re.compile(r"^\.\w+\s*\(")
INDEX = r"\s*\[(?:[^\[\]]|\[[^\]]*\])*\]"
LVALUE = re.compile(
    rf"(?:assign\s+)?(?:\{{[^}}]*\}}|[A-Za-z_][\w$]*(?:{INDEX})*"
    rf"(?:\.[A-Za-z_][\w$]*(?:{INDEX})*)*)\s*(<=|=)(?!=)"
)
CASE_LABEL = re.compile(r"(?:[\w']+(?:\s*,\s*[\w']+)*|default)\s*:(?!:)\s*")

# Identifier words that mark a line as control logic.
CONTROL_WORDS = {
    "valid", "ready", "state", "next", "stall", "hold", "squash", "flush",
    "full", "empty", "count", "ptr", "head", "tail", "busy", "pending",
    "grant", "req", "ack", "done", "fire", "en", "enable", "sel", "select",
    "pin", "pinned", "free", "alloc", "commit", "idle", "wait", "kill",
    "retire", "issue", "hit", "miss", "match", "stop", "start", "last",
    "first", "fault", "trap", "push", "pop", "credit", "lock", "older",
    "younger", "age", "lru", "victim",
}


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def matching_paren(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def assignment_op(code):
    """Position of the assignment operator of the statement on this line, or None."""
    position = len(code) - len(code.lstrip())
    prefix = re.match(r"(?:end\s+)?else\s+(?!if\b)", code[position:])
    if prefix:
        position += prefix.end()
    condition = re.match(r"(?:end\s+)?(?:else\s+)?if\s*\(", code[position:])
    if condition:
        close = matching_paren(code, position + condition.end() - 1)
        if close is None:
            return None
        position = close + 1
    rest = code[position:]
    position += len(rest) - len(rest.lstrip())
    label = CASE_LABEL.match(code, position)
    if label and not LVALUE.match(code, position):
        position = label.end()
    found = LVALUE.match(code, position)
    return found.start(1) if found else None


def binary_sites(code, symbol, skip_after, skip_before):
    sites = []
    for found in re.finditer(re.escape(symbol), code):
        start, end = found.start(), found.end()
        before = code[:start].rstrip()
        after = code[end:]
        if code[start - 1:start] in skip_before or after[:1] in skip_after:
            continue
        if not before or not re.search(r"[\w)\]']$", before):
            continue
        sites.append((start, end))
    return sites


def mutations(code):
    """Every (operator, start, end, replacement) that applies to one code line."""
    found = []
    assign_at = assignment_op(code)

    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        other = "!=" if match.group(1) == "==" else "=="
        found.append(("eq-ne", match.start(), match.end(), other))

    for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code):
        if match.start() == assign_at:
            continue
        if code[match.start() - 1:match.start()] in ("-", "|"):
            continue
        symbol = match.group(1)
        other = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[symbol]
        found.append(("lt-le", match.start(), match.end(), other))

    for match in re.finditer(r"&&|\|\|", code):
        other = "||" if match.group(0) == "&&" else "&&"
        found.append(("and-or", match.start(), match.end(), other))
        term = re.match(r"\s*!?\s*[A-Za-z_][\w.]*(\s*\[[^\]]*\])*", code[match.end():])
        if term:
            end = match.end() + term.end()
            following = code[end:].lstrip()[:1]
            if following in ("", ")", ";", "&", "|", "?"):
                start = match.start()
                while start > 0 and code[start - 1] == " ":
                    start -= 1
                found.append(("drop-term", start, end, ""))

    for symbol, other in (("&", "|"), ("|", "&")):
        for start, end in binary_sites(code, symbol, ("&", "|", "=", "-"), ("&", "|")):
            found.append(("and-or-bits", start, end, other))

    for symbol, other in (("+", "-"), ("-", "+")):
        for start, end in binary_sites(code, symbol, ("+", "-", ":", "=", ">"), ("+", "-")):
            if re.search(r"\[[^\]]*$", code[:start]) and ":" in code[end:].split("]", 1)[0]:
                continue
            found.append(("add-sub", start, end, other))

    condition = re.search(r"\bif\s*\(", code)
    if condition:
        close = matching_paren(code, condition.end() - 1)
        if close is not None:
            inner = code[condition.end():close]
            found.append(("invert-if", condition.end(), close, f"!({inner})"))

    for match in re.finditer(r"1'b[01]|(?<![\w'])'[01](?![\w'])", code):
        text = match.group(0)
        other = text[:-1] + ("1" if text[-1] == "0" else "0")
        found.append(("constant", match.start(), match.end(), other))

    for match in re.finditer(r"\b(\d+)'d(\d+)\b", code):
        width, value = int(match.group(1)), int(match.group(2))
        shifted = value + 1 if value + 1 < (1 << width) else value - 1
        found.append(("off-by-one", match.start(), match.end(), f"{width}'d{shifted}"))

    return found


def candidate_lines(root, unit):
    files = []
    sources = root / "rtl" / unit / "sources.f"
    if sources.exists():
        for entry in sources.read_text().split():
            if entry.endswith((".sv", ".v")):
                files.append(entry)
    candidates = []
    for name in files:
        in_block_comment = False
        for number, line in enumerate((root / name).read_text().splitlines(), start=1):
            if in_block_comment:
                if "*/" in line:
                    in_block_comment = False
                continue
            if line.lstrip().startswith("/*"):
                in_block_comment = "*/" not in line
                continue
            code = code_of(line)
            stripped = code.strip()
            if not stripped or SKIP_START.match(stripped):
                continue
            if any(rule.match(stripped) for rule in (DECLARATION, INSTANCE_PORT, CONSTANT_NAME)):
                continue
            options = mutations(code)
            if options:
                words = set(re.split(r"[^a-z]+|_", code.lower()))
                control = bool(re.search(r"\b(if|case)\b|\?", code)) or bool(words & CONTROL_WORDS)
                candidates.append((name, number, line, options, control))
    return candidates


def catching_test(root, unit):
    """The unit's own testbench, else one that compiles its files, else the full suite."""
    own = root / "dv" / "unit" / unit / "unit.mk"
    if own.exists():
        return f"unit-{unit}"
    for makefile in sorted((root / "dv" / "unit").glob("*/unit.mk")):
        if f"rtl/{unit}/" in makefile.read_text():
            return f"unit-{makefile.parent.name}"
    return "test"


def random_source(path, seed):
    """Fixed byte stream for shuf, so a draw can be repeated exactly."""
    with open(path, "wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle(keys, count, source):
    if count <= 0 or not keys:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Add drawn mutants to the mutant table.")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--root", type=Path, default=Path("."))
    parser.add_argument("--table", type=Path, default=None)
    args = parser.parse_args()

    root = args.root.resolve()
    table_path = args.table or root / "dv" / "mutants" / "mutants.tsv"
    rows = table.read(table_path)
    used = {(row["file"], int(row["line"])) for row in rows}

    candidates = {}
    for unit in UNITS:
        for name, number, line, options, control in candidate_lines(root, unit):
            if (name, number) not in used:
                candidates[f"{name}:{number}"] = (unit, name, number, line, options, control)
    if not candidates:
        sys.exit("draw: no RTL line of any unit can be mutated")

    # Half of the draw comes from control lines. A short class is topped up
    # from the other one.
    control_keys = sorted(key for key, value in candidates.items() if value[5])
    data_keys = sorted(key for key, value in candidates.items() if not value[5])
    want_control = min(args.count // 2, len(control_keys))
    want_data = min(args.count - want_control, len(data_keys))
    want_control = min(args.count - want_data, len(control_keys))

    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        random_source(source, args.seed)
        drawn = shuffle(control_keys, want_control, source) + shuffle(data_keys, want_data, source)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for key in drawn:
        unit, name, number, line, options, _ = candidates[key]
        # Operator first, then its site, so a line with many sites of one
        # operator does not crowd out the others.
        picker = random.Random(f"{args.seed}:{key}")
        operator = picker.choice(sorted({option[0] for option in options}))
        _, start, end, replacement = picker.choice([o for o in options if o[0] == operator])
        code = code_of(line)
        mutated = code[:start] + replacement + code[end:]
        test = catching_test(root, unit)
        rows.append({
            "id": f"M{next_id:03d}",
            "unit": unit,
            "file": name,
            "line": str(number),
            "operator": operator,
            "old": code.strip(),
            "new": mutated.strip(),
            "test": test,
            "status": "drawn",
            "note": "",
        })
        next_id += 1

    table.write(table_path, rows)
    print(f"draw: added {len(drawn)} rows to {table_path}")


if __name__ == "__main__":
    main()
