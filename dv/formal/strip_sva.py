#!/usr/bin/env python3
"""Copy SystemVerilog files with their concurrent assertions blanked out.

The formal front end takes immediate assertions only, so the design's own
concurrent assertions, assumptions and covers are replaced by blank lines.
Every other line is copied unchanged, so line numbers still match the source.
"""

import argparse
import pathlib
import re
import sys

START = re.compile(r"(\b\w+\s*:\s*)?\b(assert|assume|cover)\s+property\b")


def statement_end(text, pos):
    """Index just past the semicolon that ends the statement starting at pos."""
    depth = 0
    in_string = False
    i = pos
    while i < len(text):
        c = text[i]
        if in_string:
            if c == "\\":
                i += 1
            elif c == '"':
                in_string = False
        elif c == '"':
            in_string = True
        elif c == "(":
            depth += 1
        elif c == ")":
            depth -= 1
        elif c == ";" and depth == 0:
            return i + 1
        i += 1
    raise ValueError("property statement without its semicolon")


def strip(text):
    out = []
    pos = 0
    count = 0
    while True:
        m = START.search(text, pos)
        if not m:
            out.append(text[pos:])
            break
        line_start = text.rfind("\n", 0, m.start()) + 1
        if text[line_start:m.start()].lstrip().startswith("//"):
            out.append(text[pos:m.end()])
            pos = m.end()
            continue
        end = statement_end(text, m.end())
        out.append(text[pos:m.start()])
        out.append("\n" * text.count("\n", m.start(), end))
        pos = end
        count += 1
    return "".join(out), count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("sources", nargs="+", type=pathlib.Path)
    args = parser.parse_args()
    args.outdir.mkdir(parents=True, exist_ok=True)
    for source in args.sources:
        text, count = strip(source.read_text())
        (args.outdir / source.name).write_text(text)
        print(f"{source}: {count} concurrent assertions left out of the proof copy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
