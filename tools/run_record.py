#!/usr/bin/env python3
import json
import sys


def main():
    if len(sys.argv) != 3:
        print("usage: run_record.py RECORD EXIT_CODE", file=sys.stderr)
        return 2
    path, seen = sys.argv[1], int(sys.argv[2])
    try:
        with open(path) as handle:
            record = json.load(handle)
        end = record["end"]
        code = int(record["exit_code"])
        reasons = record.get("reasons", [])
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"{path}: no readable run record ({error})")
        return 2

    for reason in reasons:
        print(f"{path}: {reason.get('code', '?')} {reason.get('detail', '')}")
    if code != seen:
        print(f"{path}: record says exit {code}, the run exited {seen}")
        return 2
    if end != "pass" or seen != 0:
        print(f"{path}: {record.get('step', '?')} ended '{end}' (exit {seen})")
        return 1
    print(f"{path}: {record.get('step', '?')} passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
