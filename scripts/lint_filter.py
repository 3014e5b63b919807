#!/usr/bin/env python3
"""Judge slang's diagnostics against the lint waivers"""

import re
import sys

DIAGNOSTIC = re.compile(r"^(?P<file>[^\s:]+):(?P<line>\d+):(?P<column>\d+): (?P<kind>warning|error|note): "
                        r"(?P<text>.*?)(?: \[-W(?P<code>[\w-]+)\])?$")
INSTANCE = re.compile(r"^\s+in (instance: |\d+ instances)")


def read_waivers(path):
    """Waivers as (code, file, word), each with a reason."""
    waivers = []
    bad = False
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 4 or not all(parts):
                print(f"lint: {path}:{number}: a waiver needs a code, a file, a word and a reason")
                bad = True
                continue
            waivers.append(tuple(parts[:3]))
    return waivers, bad


def has_word(text, word):
    return re.search(r"(?<![\w.])" + re.escape(word) + r"(?!\w)", text) is not None


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: lint_filter.py <waivers> <slang log>")
    waivers, bad = read_waivers(sys.argv[1])
    with open(sys.argv[2], errors="replace") as handle:
        lines = handle.read().splitlines()

    # A diagnostic is the instance it is found in, its first line, the source text under it and its notes
    waived = 0
    index = 0
    context = []
    while index < len(lines):
        line = lines[index]
        index += 1
        if INSTANCE.match(line):
            context.append(line)
            continue
        match = DIAGNOSTIC.match(line)
        if not match:
            if line.strip() and not line.startswith((" ", "\t")):
                print("lint: unknown line from slang: " + line)
                bad = True
            continue
        block = context + [line]
        context = []
        while index < len(lines) and not INSTANCE.match(lines[index]) and (
                lines[index].startswith((" ", "\t")) or
                (DIAGNOSTIC.match(lines[index]) and DIAGNOSTIC.match(lines[index]).group("kind") == "note")):
            block.append(lines[index])
            index += 1
        if match.group("kind") == "note":
            continue
        code = match.group("code") or ""
        text = "\n".join(block)
        if match.group("kind") == "warning" and any(
                code == w_code and (w_file == "*" or match.group("file").endswith(w_file)) and has_word(text, w_word)
                for w_code, w_file, w_word in waivers):
            waived += 1
            continue
        print(text)
        bad = True
    if waived:
        print(f"lint: {waived} slang warnings waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
