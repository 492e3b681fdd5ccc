#!/usr/bin/env python3
"""Checks that every line range of a coverage configuration holds what it names."""

import re
import sys
from pathlib import Path

MARKER = re.compile(r"^\s*//\s*(function|task|line):\s*(.+?)\s*$")
RANGE = re.compile(r"^\s*coverage_off\b.*\s-lines\s+(\S+)")
FILE = re.compile(r'\s-file\s+"([^"]+)"')


def check_range(path, lines, kind, name):
    """Returns a fault, or None when the range holds the named item."""
    if any(c in path for c in "*?["):
        return "a checked range needs a file name, not a pattern"
    source = Path(path)
    if not source.is_file():
        return "no such file"
    text = source.read_text().splitlines()

    bounds = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
    if not bounds:
        return f"lines {lines} is not N or N-M"
    first = int(bounds.group(1))
    last = int(bounds.group(2) or first)
    if not 1 <= first <= last <= len(text):
        return f"lines {lines} lie outside the file's {len(text)} lines"

    if kind == "line":
        if first != last:
            return "a line marker names one line, not a range"
        if text[first - 1].strip() != name:
            return f"line {first} holds '{text[first - 1].strip()}'"
        return None

    # A function or task runs from its header to the first end keyword after it
    header = re.compile(rf"\b{kind}\b.*\b{re.escape(name)}\s*[(;]")
    if not header.search(text[first - 1]):
        return f"line {first} is not the header of {kind} {name}: '{text[first - 1].strip()}'"
    end = re.compile(rf"^\s*end{kind}\b")
    for number in range(first, len(text)):
        if end.match(text[number]):
            if number + 1 != last:
                return f"{kind} {name} ends on line {number + 1}, not {last}"
            return None
    return f"{kind} {name} has no end{kind}"


def main():
    config = Path(sys.argv[1] if len(sys.argv) > 1 else "lint/coverage.vlt")
    if not config.is_file():
        print(f"FAIL {config} is missing")
        return 1

    faults = 0
    marker = None
    for number, line in enumerate(config.read_text().splitlines(), 1):
        where = f"{config}:{number}"
        found = MARKER.match(line)
        if found:
            if marker:
                print(f"FAIL {where}: marker on line {marker[0]} has no range below it")
                faults += 1
            marker = (number, found.group(1), found.group(2))
            continue

        ranged = RANGE.match(line)
        if ranged:
            path = FILE.search(line)
            if not marker:
                fault = "no marker on the line above names what the range holds"
            elif not path:
                fault = "no -file"
            else:
                fault = check_range(path.group(1), ranged.group(1), marker[1], marker[2])
            if fault:
                print(f"FAIL {where}: {fault}")
                faults += 1
            else:
                print(f"ok   {where}: {path.group(1)} lines {ranged.group(1)} hold {marker[1]} {marker[2]}")
        elif marker:
            print(f"FAIL {where}: marker on line {marker[0]} has no range below it")
            faults += 1
        marker = None

    if marker:
        print(f"FAIL {config}: marker on line {marker[0]} has no range below it")
        faults += 1
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
