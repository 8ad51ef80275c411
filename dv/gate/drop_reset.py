#!/usr/bin/env python3
import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--instance")
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    with open(args.netlist) as source:
        text = source.read()

    # Every cell pin on the rst net
    if not args.instance:
        text, count = re.subn(r"(\.\\?[\w\[\]]+\s*)\(\s*rst\s*\)", r"\1(1'b0)", text)
        if count == 0:
            sys.exit(f"drop_reset: no pin on rst in {args.netlist}")
        with open(args.output, "w") as copy:
            copy.write(text)
        return

    # Instance header, then its connections up to the closing parenthesis
    header = re.compile(r"^\s*\S+\s+\\?" + re.escape(args.instance) + r"\s*\(", re.MULTILINE)
    match = header.search(text)
    if not match:
        sys.exit(f"drop_reset: no instance {args.instance} in {args.netlist}")
    end = text.index(");", match.end())
    body = text[match.end():end]
    body, count = re.subn(r"\.rst\(\s*[^)]*\)", ".rst(1'b0)", body)
    if count != 1:
        sys.exit(f"drop_reset: instance {args.instance} has {count} rst connections, expected 1")

    with open(args.output, "w") as copy:
        copy.write(text[:match.end()] + body + text[end:])


if __name__ == "__main__":
    main()
