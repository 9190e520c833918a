#!/usr/bin/env python3
import json
import re
import sys

HEADER = re.compile(r"^generated-by: gatesyn ")
MESSAGE = re.compile(r"^(ERROR|Warning|Note): \[([A-Z]+-\d+)\] ?(.*)$")
# The tool prints 20 warnings of a code at most and then a note with the
# number left out. That sum must equal the count of the run record.
MORE = re.compile(r"^(\d+) more like these$")


def main():
    if len(sys.argv) < 4:
        print("usage: elab_gate.py LOG RECORD CODE...", file=sys.stderr)
        return 2
    log_path, record_path, codes = sys.argv[1], sys.argv[2], sys.argv[3:]

    try:
        with open(log_path) as handle:
            lines = handle.read().splitlines()
        with open(record_path) as handle:
            recorded = json.load(handle)["counts"]["warnings_by_code"]
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"{log_path}: cannot read the log or its run record ({error})")
        return 2
    if not any(HEADER.match(line) for line in lines):
        print(f"{log_path}: no tool header, so this is not a log of the elaboration check")
        return 2

    shown = {code: [] for code in codes}
    hidden = {code: 0 for code in codes}
    for line in lines:
        match = MESSAGE.match(line)
        if not match or match.group(2) not in shown:
            continue
        level, code, text = match.groups()
        more = MORE.match(text)
        if level == "Warning":
            shown[code].append(line)
        elif level == "Note" and more:
            hidden[code] += int(more.group(1))
        else:
            print(f"{log_path}: unparsed line: {line}")
            return 2

    failed = False
    for code in codes:
        count = len(shown[code]) + hidden[code]
        expected = recorded.get(code, 0)
        if not isinstance(expected, int) or count != expected:
            print(f"{log_path}: {count} warnings {code} in the log, {expected} in the run record")
            return 2
        if count:
            failed = True
            print(f"{log_path}: {count} warnings {code}, {hidden[code]} of them not shown")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
