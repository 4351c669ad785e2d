#!/usr/bin/env python3
"""Prints the line counts of the case arms of the two functions in return_probe.sv."""

import re
import sys

ARM = re.compile(r"^\s*(2'd\d|default):")


def main():
    source, data = sys.argv[1], sys.argv[2]
    with open(source) as handle:
        text = handle.read().split("\n")
    function = {}
    current = None
    for number, line in enumerate(text, start=1):
        found = re.search(r"function automatic logic (\w+)", line)
        if found:
            current = found.group(1)
        if current and ARM.match(line):
            function[number] = current
    if len(function) != 8:
        sys.exit(f"expected 8 case arms in {source}, found {len(function)}")

    counts = {}
    with open(data) as handle:
        for line in handle:
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01")[1:])
            if fields.get("page", "").startswith("v_line") and int(fields["l"]) in function:
                counts[int(fields["l"])] = int(match.group(2))
    missing = sorted(set(function) - set(counts))
    if missing:
        sys.exit(f"no line point for case arms on lines {missing}")
    for number in sorted(function):
        print(f"{function[number]} line {number}: {counts[number]}")


if __name__ == "__main__":
    main()
